// Self-checking unit testbench of the writeback buffer, regulator and AXI4 master.
module tb_gyb_wbuf;
  import gyb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned FOOTPRINT = 24;  // lines per bank in random traffic
  localparam int unsigned FWD_LIMIT = 200;  // cycles from a DATA answer to its line
  localparam int unsigned RD_MAX = 32;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT SIGNALS
  cfg_t                          i_cfg;
  cfg_cmd_t                      i_cmd;
  logic          [NUM_BANKS-1:0] wb_open_valid;
  wb_open_t      [NUM_BANKS-1:0] wb_open;
  logic          [   NUM_WB-1:0] wb_free;
  logic          [NUM_BANKS-1:0] stage_valid;
  stage_line_t   [NUM_BANKS-1:0] stage;
  logic          [NUM_BANKS-1:0] stage_ready;
  logic          [NUM_BANKS-1:0] alloc_valid;
  alloc_req_t    [NUM_BANKS-1:0] alloc;
  logic          [NUM_BANKS-1:0] ans_valid;
  alloc_ans_t    [NUM_BANKS-1:0] ans;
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
  logic                          rbeat_valid;
  dram_rbeat_t                   rbeat;
  logic                          wr_timeout_evt;
  logic                          wr_error_evt;
  dram_err_evt_t                 err_rec;
  hold_rel_t                     hold_rel;
  hold_rel_ans_t                 hold_rel_ans;
  hold_status_t                  hold_status;
  logic                          m_awvalid;
  logic                          m_awready;
  logic          [   M_ID_W-1:0] m_awid;
  logic          [   ADDR_W-1:0] m_awaddr;
  logic          [          7:0] m_awlen;
  logic          [          2:0] m_awsize;
  logic          [          1:0] m_awburst;
  logic          [   USER_W-1:0] m_awuser;
  logic                          m_wvalid;
  logic                          m_wready;
  logic          [ M_DATA_W-1:0] m_wdata;
  logic          [ M_STRB_W-1:0] m_wstrb;
  logic                          m_wlast;
  logic                          m_wuser;
  logic                          m_bvalid;
  logic                          m_bready;
  logic          [   M_ID_W-1:0] m_bid;
  logic          [          1:0] m_bresp;
  logic                          m_arvalid;
  logic                          m_arready;
  logic          [   M_ID_W-1:0] m_arid;
  logic          [   ADDR_W-1:0] m_araddr;
  logic          [          7:0] m_arlen;
  logic          [          2:0] m_arsize;
  logic          [          1:0] m_arburst;
  logic          [   USER_W-1:0] m_aruser;
  logic                          m_rvalid;
  logic                          m_rready;
  logic          [   M_ID_W-1:0] m_rid;
  logic          [ M_DATA_W-1:0] m_rdata;
  logic          [          1:0] m_rresp;
  logic                          m_rlast;
  logic                          m_ruser;
  logic          [ NUM_MSHR-1:0] rd_live;
  logic          [NUM_BANKS-1:0] wb_dep_valid;
  wb_rd_dep_t    [NUM_BANKS-1:0] wb_dep;

  gyb_wbuf u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (i_cfg),
      .i_cmd           (i_cmd),
      .i_wb_open_valid (wb_open_valid),
      .i_wb_open       (wb_open),
      .i_wb_dep_valid  (wb_dep_valid),
      .i_wb_dep        (wb_dep),
      .o_wb_free       (wb_free),
      .i_stage_valid   (stage_valid),
      .i_stage         (stage),
      .o_stage_ready   (stage_ready),
      .i_alloc_valid   (alloc_valid),
      .i_alloc         (alloc),
      .i_ans_valid     (ans_valid),
      .i_ans           (ans),
      .o_fwd_ans       (fwd_ans),
      .i_fwdq_valid    (fwdq_valid),
      .i_fwdq          (fwdq),
      .o_fwdq_ans      (fwdq_ans),
      .o_fwd_valid     (fwd_valid),
      .o_fwd           (fwd),
      .o_wb_done       (wb_done),
      .i_rd_live       (rd_live),
      .o_hold_rel      (hold_rel),
      .i_hold_rel_ans  (hold_rel_ans),
      .o_hold_status   (hold_status),
      .i_rd_valid      (rd_valid),
      .i_rd            (rd),
      .o_rd_ready      (rd_ready),
      .o_rbeat_valid   (rbeat_valid),
      .o_rbeat         (rbeat),
      .o_wr_timeout_evt(wr_timeout_evt),
      .o_wr_error_evt  (wr_error_evt),
      .o_err           (err_rec),
      .o_m_awvalid     (m_awvalid),
      .i_m_awready     (m_awready),
      .o_m_awid        (m_awid),
      .o_m_awaddr      (m_awaddr),
      .o_m_awlen       (m_awlen),
      .o_m_awsize      (m_awsize),
      .o_m_awburst     (m_awburst),
      .o_m_awuser      (m_awuser),
      .o_m_wvalid      (m_wvalid),
      .i_m_wready      (m_wready),
      .o_m_wdata       (m_wdata),
      .o_m_wstrb       (m_wstrb),
      .o_m_wlast       (m_wlast),
      .o_m_wuser       (m_wuser),
      .i_m_bvalid      (m_bvalid),
      .o_m_bready      (m_bready),
      .i_m_bid         (m_bid),
      .i_m_bresp       (m_bresp),
      .o_m_arvalid     (m_arvalid),
      .i_m_arready     (m_arready),
      .o_m_arid        (m_arid),
      .o_m_araddr      (m_araddr),
      .o_m_arlen       (m_arlen),
      .o_m_arsize      (m_arsize),
      .o_m_arburst     (m_arburst),
      .o_m_aruser      (m_aruser),
      .i_m_rvalid      (m_rvalid),
      .o_m_rready      (m_rready),
      .i_m_rid         (m_rid),
      .i_m_rdata       (m_rdata),
      .i_m_rresp       (m_rresp),
      .i_m_rlast       (m_rlast),
      .i_m_ruser       (m_ruser)
  );

  // RANDOM NUMBERS
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic line_t rnd_line();
    line_t l;
    for (int w = 0; w < LINE_W / 32; w++) l[w*32+:32] = rnd();
    return l;
  endfunction

  function automatic line_t merge(line_t old, line_t data, strb_t strb);
    line_t r;
    r = old;
    for (int k = 0; k < STRB_W; k++) if (strb[k]) r[k*8+:8] = data[k*8+:8];
    return r;
  endfunction

  // ERRORS
  int unsigned errors = 0;
  int unsigned n_ans[4];
  int unsigned n_fwd = 0;
  int unsigned n_same_line_open = 0;
  int unsigned n_open_query_same_cycle = 0;
  int unsigned n_slverr = 0;
  int unsigned n_partial = 0;
  int unsigned n_w_before_aw = 0;
  int unsigned n_reopen_next = 0;
  int unsigned n_rec_resp = 0;
  int unsigned n_rec_timeout = 0;
  int unsigned n_rec_collision = 0;
  int unsigned n_poison_beat[2] = '{0, 0};
  longint unsigned cycle = 0;
  bit first_after_reset = 0;

  // Forwarding races, counted where the model sees them
  int unsigned n_race_open_prev = 0;  // line opened in the cycle before the query
  int unsigned n_race_ok = 0;  // the write the answer depends on gets B OKAY in the query cycle
  int unsigned n_race_fail = 0;  // ... an error response
  int unsigned n_race_timeout = 0;  // ... a timeout
  int unsigned n_race_data_fail = 0;  // a full line named in a DATA answer fails in the cycle
  int unsigned n_race_release = 0;  // the line's hold is released in the query cycle
  int unsigned n_race_cover = 0;  // a full line ends the line's hold in the query cycle
  int unsigned n_data_refused = 0;  // DATA answer to a request the MSHR unit refused
  int unsigned n_b4_wait = 0;  // WAIT answer to a granted request
  int unsigned n_requery = 0;
  int unsigned n_fwd_rblock = 0;  // forwarded line while a read beat waited
  int unsigned n_fwd_expected = 0;
  int unsigned n_requery_young = 0;  // re-query of a line with writes younger than the miss
  int unsigned n_rd_block = 0;  // writes opened behind a live read
  int unsigned n_rd_block_end = 0;

  task automatic fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, msg);
    if (errors == 20) begin
      $fatal(1, "FAIL: too many errors");
    end
  endtask

  // REFERENCE MODEL OF THE ENTRIES
  typedef enum int {
    FATE_OK,
    FATE_SLVERR,
    FATE_LATE,    // B withheld, delivered later
    FATE_RELEASE  // B withheld, never delivered, hold released by firmware
  } fate_e;

  typedef struct {
    bit         busy;
    line_addr_t addr;
    bit         partial;
    part_t      charge;
    line_t      data;
    strb_t      strb;
    bit         poison;
    longint     seq;
    logic [3:0] gen;
    bit         staged;
    bit         aw_done;
    longint     aw_cycle;
    bit         w_done;
    bit         b_done;       // B delivered on time or late
    bit         timed_out;
    bit         hold;         // line held: queries answer HELD until the entry is free
    bit         orphan;       // timed out, B not yet delivered
    bit         covered;      // a younger write of all 64 bytes of the line has arrived
    bit         released;     // hold or orphan released by firmware
    int         fwd_waiting;  // DATA answers not yet delivered
    fate_e      fate;
    longint     free_cycle;
    longint     open_cycle;
    longint     ok_cycle;     // cycle of the B OKAY in time
    longint     fail_cycle;   // cycle of the error response or the timeout
    longint     pin_cycle;    // no free may be seen up to this cycle
    bit         rd_block;     // waits behind the read of MSHR rd_dep
    int         rd_dep;
  } ent_t;

  ent_t       ent           [     NUM_WB];
  longint     seq_next = 0;
  int         young_entry   [line_addr_t];  // youngest entry ever opened for the line
  longint     young_seq     [line_addr_t];

  // Forwards expected per MSHR
  bit         fwd_exp       [   NUM_MSHR];
  int         fwd_exp_entry [   NUM_MSHR];
  line_t      fwd_exp_data  [   NUM_MSHR];
  bit         fwd_exp_poison[   NUM_MSHR];
  longint     fwd_exp_cycle [   NUM_MSHR];

  // MSHRs answered WAIT: the write they wait for, and whether it or an older write of the line
  // failed. Such an MSHR asks again for the same line only.
  bit         wrec_valid    [   NUM_MSHR];
  bit         wrec_fail     [   NUM_MSHR];
  int         wrec_entry    [   NUM_MSHR];
  line_addr_t wrec_addr     [   NUM_MSHR];

  function automatic bit wrec_any(int m);
    return wrec_valid[m] || wrec_fail[m];
  endfunction

  // A failure of entry f fails the MSHRs waiting on f or on a younger write of its line
  function automatic void wrec_failed(int f);
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (wrec_valid[m] && (wrec_entry[m] == f || (ent[wrec_entry[m]].addr == ent[f].addr &&
                                                   ent[wrec_entry[m]].seq > ent[f].seq))) begin
        wrec_valid[m] = 0;
        wrec_fail[m]  = 1;
      end
    end
  endfunction

  // MSHR MODEL
  // What the MSHR unit does with its answers: a DATA answer waits for its forward, a WAIT answer
  // asks again after a done event seen in a later cycle than the answer, anything else ends.
  // At most one MSHR is busy with a line, as the MSHR unit's CAM keeps it.
  typedef enum int {
    MS_IDLE,
    MS_PEND,  // granted or asking, answer not yet seen
    MS_FWD,
    MS_WAIT
  } mshr_st_e;

  mshr_st_e   mshr_st       [NUM_MSHR];
  line_addr_t mshr_line     [NUM_MSHR];
  bit         mshr_done_seen[NUM_MSHR];

  function automatic bit line_free(line_addr_t a);
    for (int m = 0; m < NUM_MSHR; m++) if (mshr_st[m] != MS_IDLE && mshr_line[m] == a) return 0;
    return 1;
  endfunction

  function automatic int idle_mshr();
    int k;
    k = rnd() % NUM_MSHR;
    for (int j = 0; j < NUM_MSHR; j++)
    if (mshr_st[(k+j)%NUM_MSHR] == MS_IDLE) return (k + j) % NUM_MSHR;
    return -1;
  endfunction

  // QUERIES IN FLIGHT
  // The base answer of a query is worked out in its own cycle. The B, error response or timeout
  // of that cycle is applied in the next one, when the answer is out and the model has seen them.
  typedef struct {
    bit         valid;
    bit         requery;
    bit         read;           // bank request that may get a DRAM-read MSHR
    int         m;              // asking MSHR of a re-query
    line_addr_t addr;
    fwd_ans_e   base;
    int         entry;          // forwarded or awaited entry
    bit         entry_open;     // opened in the query cycle
    int         n_reach;
    int         reach[NUM_WB];  // entries whose failure in the query cycle fails a WAIT
    line_t      data;
    bit         poison;
    bit         rec_fail;
    bit         rec_wait;
    longint     qcycle;
  } query_t;

  query_t   q_bank          [  NUM_BANKS];
  query_t   q_re;
  fwd_ans_e bank_result     [  NUM_BANKS];
  int       bank_mshr       [  NUM_BANKS];  // MSHR granted to the last request, or -1
  int       bank_seq        [  NUM_BANKS];
  fwd_ans_e requery_result;
  int       requery_seq = 0;

  // Victim staging queues per bank
  int       stage_q         [  NUM_BANKS]                                             [$];

  // Expected DRAM contents after every write lands, and the DRAM itself
  line_t    mem_exp         [line_addr_t];
  line_t    mem             [line_addr_t];

  function automatic line_t mem_read(line_addr_t a);
    if (mem.exists(a)) return mem[a];
    return '0;
  endfunction

  function automatic line_t mem_exp_read(line_addr_t a);
    if (mem_exp.exists(a)) return mem_exp[a];
    return '0;
  endfunction

  function automatic bit write_open(int e);
    return ent[e].busy && !ent[e].b_done && !ent[e].released;
  endfunction

  // Held and not yet released: the entry the release command works on
  function automatic bit holding(int e);
    return ent[e].busy && ent[e].hold && !ent[e].released;
  endfunction

  function automatic longint this_young_seq(line_addr_t a);
    return young_seq[a];
  endfunction

  // Base answer from the youngest entry of the line, opens of this cycle included: a full line
  // whose write has not completed is forwarded, a hold answers HELD, and a partial write not
  // yet answered makes the miss wait. A released hold still answers until its entry is free.
  function automatic fwd_ans_e model_answer(line_addr_t a, output int entry);
    int     young;
    longint seq;
    bit     any_held;
    young    = -1;
    any_held = 0;
    entry    = -1;
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy && ent[e].addr == a && ent[e].hold) any_held = 1;
    end
    // Once the youngest write of the line is gone, DRAM holds the newest data
    if (young_entry.exists(a)) begin
      young = young_entry[a];
      seq   = this_young_seq(a);
      if (!ent[young].busy || ent[young].seq != seq) young = -1;
    end
    if (young >= 0) entry = young;
    if (young >= 0 && !ent[young].partial && !ent[young].hold && !ent[young].b_done)
      return FWD_DATA;
    if (any_held) return FWD_HELD;
    if (young >= 0 && ent[young].partial && write_open(young)) return FWD_WAIT;
    return FWD_NONE;
  endfunction

  // Query of this cycle, its base answer and what later decides it
  function automatic query_t make_query(bit requery, bit read, int m, line_addr_t a);
    query_t q;
    q.valid      = 1;
    q.requery    = requery;
    q.read       = read;
    q.m          = m;
    q.addr       = a;
    q.qcycle     = cycle;
    q.base       = model_answer(a, q.entry);
    q.entry_open = (q.entry >= 0) && (ent[q.entry].open_cycle == cycle);
    q.n_reach    = 0;
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy && ent[e].addr == a) begin
        q.reach[q.n_reach] = e;
        q.n_reach++;
      end
    end
    if (q.entry >= 0) begin
      q.data   = ent[q.entry].data;
      q.poison = ent[q.entry].poison;
    end
    q.rec_fail = requery && wrec_fail[m];
    q.rec_wait = requery && wrec_valid[m];
    return q;
  endfunction

  function automatic void count_fail_race(query_t q);
    for (int i = 0; i < q.n_reach; i++) begin
      if (ent[q.reach[i]].fail_cycle == q.qcycle) begin
        if (ent[q.reach[i]].timed_out) n_race_timeout++;
        else n_race_fail++;
        return;
      end
    end
  endfunction

  // Answer of a query of the cycle before, with the events of its cycle applied. A waiting
  // MSHR keeps waiting for its write until that write or an older one fails (HELD) or gets
  // B OKAY (then it is answered as a new query). A WAIT whose write fails or gets B OKAY in
  // the query cycle becomes HELD or NONE; a DATA line that gets B OKAY then becomes NONE.
  // A re-query is answered from its MSHR's record alone: writes of the line that entered
  // after the miss are younger than it, so once its write has B OKAY the miss reads DRAM.
  function automatic fwd_ans_e final_answer(query_t q, output bit from_record);
    from_record = 0;
    if (q.rec_fail) begin
      from_record = 1;
      return FWD_HELD;
    end
    if (q.rec_wait && (wrec_fail[q.m] || wrec_valid[q.m])) begin
      from_record = 1;
      if (wrec_fail[q.m]) count_fail_race(q);
      return wrec_fail[q.m] ? FWD_HELD : FWD_WAIT;
    end
    if (q.rec_wait) n_race_ok++;
    if (q.requery) begin
      if (q.base != FWD_NONE) n_requery_young++;
      return FWD_NONE;
    end
    if (q.base == FWD_DATA) begin
      if (!q.entry_open && ent[q.entry].ok_cycle == q.qcycle) begin
        n_race_ok++;
        return FWD_NONE;
      end
      if (ent[q.entry].fail_cycle == q.qcycle) n_race_data_fail++;
    end
    if (q.base == FWD_WAIT) begin
      for (int i = 0; i < q.n_reach; i++) begin
        if (ent[q.reach[i]].fail_cycle == q.qcycle) begin
          count_fail_race(q);
          return FWD_HELD;
        end
      end
      if (!q.entry_open && ent[q.entry].ok_cycle == q.qcycle) begin
        n_race_ok++;
        return FWD_NONE;
      end
    end
    return q.base;
  endfunction

  // DRAM MODEL STATE
  typedef struct {
    logic [M_ID_W-1:0] id;
    line_addr_t        addr;
    part_t             part;
  } rd_req_t;

  typedef struct {
    logic [M_ID_W-1:0] id;
    line_addr_t        addr;
    int                beat;
    longint            ready_cycle;
  } rd_inflight_t;

  typedef struct {
    int     entry;
    longint ready_cycle;
    bit     withheld;
  } b_pending_t;

  rd_req_t      rd_expect_q    [        $];  // granted reads in grant order
  rd_req_t      rd_cur         [NUM_PARTS];
  rd_inflight_t rd_fly         [        $];
  bit           rd_id_busy     [      256];
  int           rd_outstanding;
  part_t        rd_id_part     [      256];
  int           rd_part_out    [NUM_PARTS];  // reads offered or in flight, per partition
  longint       rd_take_cycle  [NUM_PARTS];
  typedef struct {
    logic [M_DATA_W-1:0] data;
    logic [M_STRB_W-1:0] strb;
    logic                last;
    logic                user;
  } w_beat_t;

  int aw_q[$];  // entries whose AW arrived, waiting for W
  w_beat_t wbeat_q[$];
  int w_beat;
  b_pending_t b_q[$];
  bit b_cur_valid;
  bit b_stray;  // the B on the channel repeats the ID of a finished write
  bit stray_req;
  int stray_entry;
  int n_stray_b = 0;
  int b_cur_entry;
  bit exp_done_pulse;
  bit exp_err_pulse;
  line_addr_t exp_err_addr;
  part_t exp_err_part;
  int timeouts_seen;

  // Error unit model for hold releases, and the holds firmware asked to release
  int cover_q[$];
  bit rel_expect[NUM_WB];
  bit rel_pend;
  int rel_cur_entry;
  longint rel_ans_cycle;
  bit rel_ans_accept;
  int unsigned p_rel_accept;
  int unsigned p_release;  // per mille of cycles with a release command
  logic [NUM_WB-1:0] exp_held;
  logic [NUM_WB-1:0] hold_now;
  logic [NUM_WB-1:0] hold_prev;
  bit rel_busy_prev;
  int n_cover_end = 0;
  int n_release = 0;
  int n_rel_req = 0;
  int n_rel_refused = 0;

  // TRAFFIC KNOBS
  typedef enum int {
    GRANT_RANDOM,
    GRANT_FORCE,
    GRANT_REFUSE
  } grant_e;

  localparam alloc_kind_e OTHER_KINDS[4] = '{
      ALLOC_FULLW,
      ALLOC_SECONDARY,
      ALLOC_VICPEND,
      ALLOC_BYPASS_WR
  };

  int unsigned p_alloc;  // bank request per bank and cycle
  int unsigned p_read_kind;  // share of requests that may get a DRAM-read MSHR
  int unsigned p_grant;
  int unsigned p_requery;  // waiting MSHR asks again after a done event
  int unsigned p_spurious;  // waiting MSHR asks again without one
  bit b3_valid[NUM_BANKS];
  alloc_kind_e b3_kind[NUM_BANKS];
  line_addr_t b3_line[NUM_BANKS];
  grant_e b3_grant[NUM_BANKS];
  int b3_mshr[NUM_BANKS];
  line_addr_t prev_open_line[NUM_BANKS];
  bit forced_alloc_valid[NUM_BANKS];
  alloc_kind_e forced_alloc_kind[NUM_BANKS];
  line_addr_t forced_alloc_line[NUM_BANKS];
  grant_e forced_alloc_grant[NUM_BANKS];
  int forced_alloc_mshr[NUM_BANKS];
  bit forced_q_valid;
  bit query_on_release;  // a bank request of the released line in the cycle of the answer
  int forced_q_m;
  line_addr_t forced_q_line;
  int unsigned p_open;
  int unsigned p_partial;
  int unsigned p_rd_dep;  // open names an MSHR of its line
  int unsigned p_rd_live_flip;
  bit rd_live_forced;
  logic [NUM_MSHR-1:0] rd_live_force;
  logic [NUM_MSHR-1:0] rd_live_prev;
  int forced_open_rd_dep;
  int late_dep[NUM_BANKS];
  int late_wb[NUM_BANKS];
  int unsigned p_query;
  int unsigned p_read;
  int unsigned p_awready;
  int unsigned p_wready;
  int unsigned p_arready;
  int unsigned p_rvalid;
  int unsigned p_slverr;
  int unsigned p_late;  // B withheld, delivered late_after cycles after it was due
  int unsigned late_after;
  bit forced_open_poison;
  int unsigned ar_period;  // nonzero: arready every ar_period cycles only
  bit rd_steady;  // reads offered on a free ID, oldest R beat first
  int unsigned rd_cap[NUM_PARTS];  // reads per partition, as its MSHR reservation
  int unsigned rd_gap;  // cycles between a taken read and the next offer
  int unsigned aw_period;
  int unsigned b_lat_min;
  int unsigned b_lat_max;
  int unsigned r_lat_min;
  int unsigned r_lat_max;
  bit [NUM_PARTS-1:0] open_parts;
  bit [NUM_PARTS-1:0] read_parts;
  int entry_part[NUM_WB];  // -1: any partition
  bit traffic_on;
  bit in_reset;
  bit part_lines;
  bit queries_on;
  bit draining;
  line_addr_t withhold_line;
  bit withhold_valid;
  fate_e withhold_fate;
  line_addr_t forced_open_line;
  bit forced_open_valid;
  bit forced_open_partial;
  bit forced_open_full_strb;
  bit [NUM_PARTS-1:0] slverr_parts;  // every write of these partitions fails
  int n_held_ans_part[NUM_PARTS];
  int aw_count[NUM_PARTS];
  int ar_count[NUM_PARTS];
  int ar_idle_slots;  // arready with no AR offered
  // Cycles of every regulator grant and of every AR and AW handshake, by charged partition
  bit lim_watch = 0;
  longint unsigned lim_grant_cycles[NUM_PARTS][$];
  longint unsigned lim_port_cycles[NUM_PARTS][$];

  function automatic line_addr_t footprint_line(int bank);
    int unsigned k;
    k = rnd() % FOOTPRINT;
    return line_addr_t'({24'h00_5A00, k[7:0], 2'(bank)});
  endfunction

  // CONFIGURATION
  task automatic cfg_default();
    i_cfg = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      i_cfg.table_active[p].pooled = 1'b1;
      i_cfg.table_active[p].size = 4'd8;
      i_cfg.table_active[p].way_mask = '1;
    end
  endtask

  task automatic model_reset();
    for (int e = 0; e < NUM_WB; e++) begin
      ent[e].busy        = 0;
      ent[e].gen         = 4'd0;
      ent[e].fwd_waiting = 0;
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      fwd_exp[m]        = 0;
      wrec_valid[m]     = 0;
      wrec_fail[m]      = 0;
      mshr_st[m]        = MS_IDLE;
      mshr_done_seen[m] = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      q_bank[b].valid       = 0;
      b3_valid[b]           = 0;
      forced_alloc_valid[b] = 0;
      prev_open_line[b]     = '1;
    end
    q_re.valid = 0;
    forced_q_valid = 0;
    query_on_release = 0;
    first_after_reset = 1;
    for (int b = 0; b < NUM_BANKS; b++) stage_q[b].delete();
    rd_expect_q.delete();
    rd_fly.delete();
    for (int i = 0; i < 256; i++) rd_id_busy[i] = 0;
    rd_outstanding = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd_part_out[p]   = 0;
      rd_take_cycle[p] = 0;
    end
    aw_q.delete();
    wbeat_q.delete();
    w_beat = 0;
    b_q.delete();
    b_cur_valid = 0;
    b_stray = 0;
    stray_req = 0;
    exp_done_pulse = 0;
    exp_err_pulse = 0;
    cover_q.delete();
    for (int e = 0; e < NUM_WB; e++) rel_expect[e] = 0;
    rel_pend = 0;
    rel_busy_prev = 0;
    hold_now = '0;
    hold_prev = '0;
    rd_live_prev = '0;
    // Writes in flight at reset are lost with the controller
    mem_exp = mem;
  endtask

  // A released write's B never comes: the controller has given it up
  task automatic release_entry(int e);
    ent[e].released = 1;
    ent[e].orphan   = 0;
    if (ent[e].fate == FATE_RELEASE) drop_withheld(e);
  endtask

  // Firmware may release once no timed-out write still has its B on the way
  function automatic bit release_safe();
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_q[i].withheld && ent[b_q[i].entry].fate == FATE_LATE) return 0;
    end
    return 1;
  endfunction

  function automatic bit any_held();
    for (int e = 0; e < NUM_WB; e++) if (holding(e) || (ent[e].busy && ent[e].orphan)) return 1;
    return 0;
  endfunction

  // Races of a query with an open in the cycle before, a hold release answered in its cycle and
  // a full line ending its line's holds in its cycle
  function automatic void count_races(line_addr_t a);
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy && ent[e].addr == a && ent[e].open_cycle == cycle - 1) n_race_open_prev++;
      if (ent[e].busy && ent[e].addr == a && ent[e].open_cycle == cycle) n_open_query_same_cycle++;
    end
    if (hold_rel_ans.valid && hold_rel_ans.accept && rel_pend && ent[rel_cur_entry].addr == a &&
        ent[rel_cur_entry].hold)
      n_race_release++;
    foreach (cover_q[i]) begin
      int f;
      f = cover_q[i];
      for (int e = 0; e < NUM_WB; e++) begin
        if (e != f && ent[e].busy && ent[e].hold && ent[e].addr == a && ent[f].addr == a &&
            ent[e].seq < ent[f].seq)
          n_race_cover++;
      end
    end
  endfunction

  // A DATA answer to a granted request or a re-query expects its line
  function automatic void expect_forward(int m, query_t q);
    fwd_exp[m]        = 1;
    fwd_exp_entry[m]  = q.entry;
    fwd_exp_data[m]   = q.data;
    fwd_exp_poison[m] = q.poison;
    fwd_exp_cycle[m]  = cycle;
    ent[q.entry].fwd_waiting++;
    mshr_st[m] = MS_FWD;
    n_fwd_expected++;
  endfunction

  function automatic void start_wait(int m, line_addr_t a, int e);
    wrec_valid[m]     = 1;
    wrec_fail[m]      = 0;
    wrec_entry[m]     = e;
    wrec_addr[m]      = a;
    mshr_st[m]        = MS_WAIT;
    mshr_line[m]      = a;
    mshr_done_seen[m] = 0;
  endfunction

  function automatic void end_mshr(int m);
    wrec_valid[m] = 0;
    wrec_fail[m]  = 0;
    mshr_st[m]    = MS_IDLE;
  endfunction

  // Lines of one partition answered HELD, where each partition writes its own lines
  function automatic void count_held(line_addr_t a, fwd_ans_e got);
    if (part_lines && got == FWD_HELD && a[33:30] != 0) n_held_ans_part[a[33:30]-1]++;
  endfunction

  // The answers of the queries of the cycle before come out in this cycle, beside the MSHR
  // unit's answers to the same bank requests
  task automatic finish_queries();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (q_bank[b].valid) begin
        fwd_ans_e exp_ans;
        bit       rec;
        bit       granted;
        exp_ans = q_bank[b].read ? final_answer(q_bank[b], rec) : FWD_NONE;
        if (fwd_ans[b] != exp_ans)
          fail($sformatf(
               "bank %0d request line %h: answer %s, expected %s",
               b,
               q_bank[b].addr,
               fwd_ans[b].name(),
               exp_ans.name()
               ));
        bank_result[b] = fwd_ans[b];
        bank_mshr[b] = (ans_valid[b] && ans[b].ans == ANS_GRANT && q_bank[b].read) ?
            int'(ans[b].mref.idx) : -1;
        count_held(q_bank[b].addr, fwd_ans[b]);
        bank_seq[b]++;
        if (q_bank[b].read) begin
          n_ans[exp_ans]++;
          if (!ans_valid[b]) fail($sformatf("bank %0d request without an MSHR answer", b));
          granted = ans_valid[b] && ans[b].ans == ANS_GRANT;
          if (granted) begin
            int m;
            m = ans[b].mref.idx;
            if (mshr_st[m] != MS_PEND || mshr_line[m] != q_bank[b].addr)
              fail($sformatf("testbench granted MSHR %0d, which it did not reserve", m));
            wrec_valid[m] = 0;
            wrec_fail[m]  = 0;
            if (exp_ans == FWD_DATA && fwd_ans[b] == FWD_DATA) expect_forward(m, q_bank[b]);
            else if (exp_ans == FWD_WAIT) begin
              start_wait(m, q_bank[b].addr, q_bank[b].entry);
              n_b4_wait++;
            end else end_mshr(m);
          end else if (exp_ans == FWD_DATA) begin
            // The entry stays pinned through the answer cycle
            ent[q_bank[b].entry].pin_cycle = cycle + 1;
            n_data_refused++;
          end
        end
      end
    end

    if (q_re.valid) begin
      fwd_ans_e exp_ans;
      bit       rec;
      int       m;
      m = q_re.m;
      exp_ans = final_answer(q_re, rec);
      if (fwdq_ans != exp_ans)
        fail($sformatf(
             "re-query of MSHR %0d line %h: answer %s, expected %s",
             m,
             q_re.addr,
             fwdq_ans.name(),
             exp_ans.name()
             ));
      requery_result = fwdq_ans;
      count_held(q_re.addr, fwdq_ans);
      requery_seq++;
      n_ans[exp_ans]++;
      if (exp_ans == FWD_DATA && fwdq_ans == FWD_DATA) begin
        wrec_valid[m] = 0;
        wrec_fail[m]  = 0;
        expect_forward(m, q_re);
      end else if (exp_ans == FWD_WAIT) begin
        if (rec) mshr_st[m] = MS_WAIT;
        else start_wait(m, q_re.addr, q_re.entry);
        mshr_done_seen[m] = 0;
      end else begin
        end_mshr(m);
      end
      q_re.valid = 0;
    end
  endtask

  // PER-CYCLE CHECKS (values of the cycle that ends at this edge)
  task automatic sample ();
    int       de;
    fwd_ans_e exp_ans;

    // Frees
    for (int e = 0; e < NUM_WB; e++) begin
      if (wb_free[e]) begin
        if (!ent[e].busy) fail($sformatf("free of idle entry %0d", e));
        else begin
          if (ent[e].fwd_waiting != 0) fail($sformatf("entry %0d freed with a forward pending", e));
          if (longint'(cycle) <= ent[e].pin_cycle)
            fail($sformatf("entry %0d freed while a DATA answer pinned it", e));
          if (!ent[e].released && (!ent[e].b_done || (ent[e].hold && !ent[e].covered)))
            fail($sformatf("entry %0d freed before its write finished or its hold ended", e));
          if (!ent[e].w_done) fail($sformatf("entry %0d freed before its W beats", e));
        end
        ent[e].busy = 0;
        ent[e].free_cycle = cycle;
      end
    end

    // Events from the previous cycle's B
    // A timeout also pulses the done event, so that a waiting miss asks again and sees the hold
    if (wb_done != (exp_done_pulse || wr_timeout_evt))
      fail($sformatf("o_wb_done %0b, expected %0b", wb_done, exp_done_pulse));
    if (wr_error_evt != exp_err_pulse) fail("o_wr_error_evt mismatch");

    // Error records: an error response, or a timeout, never both in one cycle
    if (exp_err_pulse && wr_timeout_evt) fail("error response and timeout in one cycle");
    if (exp_err_pulse) begin
      if (!err_rec.valid || err_rec.kind != ERR_WR_RESP || err_rec.addr != exp_err_addr ||
          err_rec.part != exp_err_part)
        fail($sformatf("record for the error response of line %h", exp_err_addr));
      else n_rec_resp++;
    end else if (!wr_timeout_evt && err_rec.valid) begin
      fail($sformatf("unexpected %s record for line %h", err_rec.kind.name(), err_rec.addr));
    end
    exp_done_pulse = 0;
    exp_err_pulse  = 0;
    if (wb_done) begin
      for (int m = 0; m < NUM_MSHR; m++) if (mshr_st[m] == MS_WAIT) mshr_done_seen[m] = 1;
    end

    // Timeouts: an unanswered write past the limit is held. One timeout is served per cycle
    // and waits while an error response takes the record, so it may come a few cycles late.
    // The record names the line, which has one write in flight.
    if (wr_timeout_evt) begin
      int cand;
      cand = -1;
      for (int e = 0; e < NUM_WB; e++) begin
        if (ent[e].busy && ent[e].aw_done && !ent[e].b_done && !ent[e].timed_out &&
            (cycle - ent[e].aw_cycle >= longint'(i_cfg.wr_timeout)) &&
            (cycle - ent[e].aw_cycle <= longint'(i_cfg.wr_timeout) + 6) &&
            err_rec.valid && (ent[e].addr == err_rec.addr)) begin
          cand = e;
        end
      end
      if (!err_rec.valid || err_rec.kind != ERR_WR_TIMEOUT)
        fail("write timeout without its record");
      else if (cand < 0)
        fail($sformatf("timeout record of line %h is no expired write", err_rec.addr));
      else begin
        if (err_rec.part != ent[cand].charge) fail("timeout record partition");
        ent[cand].timed_out  = 1;
        ent[cand].orphan     = 1;
        ent[cand].fail_cycle = cycle - 1;
        ent[cand].hold       = !ent[cand].covered;
        wrec_failed(cand);
        n_rec_timeout++;
      end
      timeouts_seen++;
    end
    if (i_cfg.wr_timeout != 0) begin
      for (int e = 0; e < NUM_WB; e++) begin
        if (ent[e].busy && ent[e].aw_done && !ent[e].b_done && !ent[e].timed_out &&
            (cycle - ent[e].aw_cycle > longint'(i_cfg.wr_timeout) + 7))
          fail($sformatf("entry %0d missed its write timeout", e));
      end
    end

    // Holds in force in this cycle and the one before
    hold_prev = hold_now;
    for (int e = 0; e < NUM_WB; e++) hold_now[e] = holding(e);

    // Answers to the queries of the cycle before
    finish_queries();

    // Older reads: the buffer sees each MSHR's flag a cycle late, and a write waits from its
    // open until a cycle in which its MSHR's flag is seen low
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy && ent[e].rd_block && !rd_live_prev[ent[e].rd_dep]) begin
        ent[e].rd_block = 0;
        n_rd_block_end++;
      end
    end

    // A victim's MSHR comes in the cycle after its open
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_dep_valid[b]) begin
        int e;
        e = wb_dep[b].idx;
        ent[e].rd_dep   = int'(wb_dep[b].mshr);
        ent[e].rd_block = rd_live_prev[wb_dep[b].mshr];
        if (ent[e].rd_block) n_rd_block++;
      end
    end

    // Opens driven in this cycle
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (wb_open_valid[b]) begin
        int e;
        e = wb_open[b].idx;
        ent[e].rd_dep   = int'(wb_open[b].rd_dep);
        ent[e].rd_block = wb_open[b].rd_dep_valid && rd_live_prev[wb_open[b].rd_dep];
        if (ent[e].rd_block) n_rd_block++;
        for (int f = 0; f < NUM_WB; f++)
        if (f != e && write_open(f) && ent[f].addr == wb_open[b].addr) n_same_line_open++;
        if (ent[e].free_cycle == cycle - 1) n_reopen_next++;
        if (wb_open[b].partial) n_partial++;
        ent[e].busy              = 1;
        ent[e].addr              = wb_open[b].addr;
        ent[e].partial           = wb_open[b].partial;
        ent[e].charge            = wb_open[b].charge;
        ent[e].seq               = seq_next++;
        young_entry[ent[e].addr] = e;
        young_seq[ent[e].addr]   = ent[e].seq;
        ent[e].gen               = ent[e].gen + 4'd1;
        ent[e].aw_done           = 0;
        ent[e].w_done            = 0;
        ent[e].b_done            = 0;
        ent[e].timed_out         = 0;
        ent[e].hold              = 0;
        ent[e].orphan            = 0;
        ent[e].covered           = 0;
        ent[e].released          = 0;
        ent[e].staged            = 0;
        ent[e].fwd_waiting       = 0;
        ent[e].open_cycle        = cycle;
        ent[e].ok_cycle          = -1;
        ent[e].fail_cycle        = -1;
        rel_expect[e]            = 0;
        if (ent[e].fate == FATE_OK || ent[e].fate == FATE_LATE)
          mem_exp[ent[e].addr] = merge(mem_exp_read(ent[e].addr), ent[e].data, ent[e].strb);
      end
    end

    // Forwarding queries of this cycle. Opens of the cycle before, and releases and covers
    // taking effect in this one, are counted as races.
    for (int b = 0; b < NUM_BANKS; b++) begin
      q_bank[b].valid = 0;
      if (alloc_valid[b]) begin
        bit read;
        read = (alloc[b].kind == ALLOC_MISS) || (alloc[b].kind == ALLOC_BYPASS_RD);
        q_bank[b] = make_query(0, read, -1, alloc[b].addr);
        if (read) count_races(alloc[b].addr);
      end
    end
    q_re.valid = 0;
    if (fwdq_valid) begin
      int m;
      m = fwdq.idx;
      if (wrec_any(m) && wrec_addr[m] != fwdq.addr)
        fail($sformatf("MSHR %0d asked for another line while waiting", m));
      q_re = make_query(1, 1, m, fwdq.addr);
      count_races(fwdq.addr);
      n_requery++;
    end

    rd_live_prev = rd_live;

    // Held entries shown to firmware
    for (int f = 0; f < NUM_WB; f++) exp_held[f] = holding(f);
    if (hold_status.held != exp_held)
      fail($sformatf("held entries %04h, expected %04h", hold_status.held, exp_held));
    begin
      int n;
      n = 0;
      for (int f = 0; f < NUM_WB; f++) if (ent[f].busy && ent[f].orphan && !ent[f].released) n++;
      if (int'(hold_status.orphans) != n)
        fail($sformatf("orphaned write entries %0d, expected %0d", hold_status.orphans, n));
    end

    // Release requests and answers of the error unit model
    if (hold_rel_ans.valid) begin
      int e;
      e = rel_cur_entry;
      if (hold_rel_ans.accept && ent[e].busy && !ent[e].released &&
          (ent[e].hold || ent[e].orphan)) begin
        release_entry(e);
        n_release++;
      end
    end
    if (hold_rel_ans.valid) rel_pend = 0;
    // A request was chosen from the holds of the cycle before
    if (hold_rel.valid) begin
      int e;
      e = -1;
      for (int f = 0; f < NUM_WB; f++) if (hold_prev[f] && ent[f].addr == hold_rel.addr) e = f;
      if (e < 0)
        fail($sformatf("release request for line %h, which no entry holds", hold_rel.addr));
      else if (!rel_expect[e]) fail($sformatf("release request for entry %0d not asked for", e));
      if (rel_pend) fail("second release request before the answer");
      if (e >= 0) begin
        rel_expect[e] = 0;
        rel_pend = 1;
        rel_cur_entry = e;
        rel_ans_cycle = cycle + 1;
        rel_ans_accept = chance(p_rel_accept);
        n_rel_req++;
      end
    end

    // Every hold of a command is sent before the release engine goes idle
    if (rel_busy_prev && !hold_status.busy) begin
      for (int e = 0; e < NUM_WB; e++)
      if (rel_expect[e] && holding(e)) fail($sformatf("hold of entry %0d never sent", e));
    end
    rel_busy_prev = hold_status.busy;

    // Firmware release: lone orphans drop at once, holds go one by one to the error unit
    if (i_cmd.release_wr_holds) begin
      for (int e = 0; e < NUM_WB; e++) begin
        if (ent[e].busy && ent[e].orphan && !ent[e].hold && !ent[e].released) release_entry(e);
        if (holding(e)) rel_expect[e] = 1;
      end
    end

    // Lines of all 64 bytes that arrived in the cycle before end the holds of the older
    // entries of their line, and keep those from starting one
    foreach (cover_q[i]) begin
      int f;
      f = cover_q[i];
      for (int e = 0; e < NUM_WB; e++) begin
        if (e != f && ent[e].busy && ent[e].addr == ent[f].addr && ent[e].seq < ent[f].seq) begin
          ent[e].covered = 1;
          if (ent[e].hold) n_cover_end++;
          ent[e].hold = 0;
        end
      end
    end
    cover_q.delete();

    // Staging drain
    if (!$onehot0(stage_ready)) fail("more than one staging line taken");
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (stage_ready[b] && !stage_valid[b]) fail("stage ready without valid");
      if (stage_ready[b] && stage_valid[b]) begin
        int e;
        e = stage_q[b].pop_front();
        ent[e].staged = 1;
        if (!ent[e].partial || ent[e].strb == '1) cover_q.push_back(e);
      end
    end

    // Forwarded lines
    if (fwd_valid) begin
      int m;
      m = fwd.idx;
      if (!fwd_exp[m]) fail($sformatf("unexpected forward to MSHR %0d", m));
      else begin
        if (fwd.data != fwd_exp_data[m]) fail($sformatf("forward data mismatch for MSHR %0d", m));
        if (fwd.poison != fwd_exp_poison[m]) fail("forward poison mismatch");
        ent[fwd_exp_entry[m]].fwd_waiting--;
        n_fwd++;
        fwd_exp[m] = 0;
        mshr_st[m] = MS_IDLE;
      end
    end

    // The forwarded line takes the fill buffer's write port, so RREADY is low in its cycle and
    // only then. RREADY comes from a register that is low in the first cycle after reset.
    if (!first_after_reset && m_rready != !fwd_valid)
      fail($sformatf("RREADY %0b with forwarded line valid %0b", m_rready, fwd_valid));
    if (fwd_valid && m_rvalid) n_fwd_rblock++;
    first_after_reset = 0;
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (fwd_exp[m] && (cycle - fwd_exp_cycle[m] > FWD_LIMIT))
        fail($sformatf("forward to MSHR %0d never came", m));
      if (fwd_exp[m] && (cycle - fwd_exp_cycle[m] > FWD_LIMIT)) begin
        fwd_exp[m] = 0;
        mshr_st[m] = MS_IDLE;
      end
    end

    // Read requests, at most one taken per cycle. The ready is chosen a cycle ahead, so it
    // may come without a valid.
    if (!$onehot0(rd_ready)) fail("more than one read ready in a cycle");
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (rd_valid[p] && rd_ready[p]) rd_expect_q.push_back(rd_cur[p]);
    end

    // Read beats pass through in the cycle of their R handshake
    if (rbeat_valid !== (m_rvalid && m_rready)) fail("read beat not passed in its R cycle");
    if (rbeat_valid) begin
      dram_rbeat_t x;
      x.id = m_rid;
      x.data = m_rdata;
      x.resp = axi_resp_e'(m_rresp);
      x.last = m_rlast;
      x.poison = m_ruser;
      if (rbeat != x) fail("read beat mismatch");
    end
  endtask

  // DRAM SLAVE CHECKS
  task automatic dram_sample();
    // AR
    if (m_arready && !m_arvalid) ar_idle_slots++;
    if (m_arvalid && m_arready) begin
      rd_req_t x;
      rd_inflight_t f;
      if (rd_expect_q.size() == 0) fail("AR without a granted read");
      else begin
        x = rd_expect_q.pop_front();
        if (m_arid != x.id || m_araddr != {x.addr, 6'b0} || m_aruser != x.part)
          fail("AR fields differ from the granted read");
        ar_count[x.part]++;
      end
      if (m_arlen != 8'd1 || m_arsize != 3'd5 || m_arburst != 2'b01) fail("AR burst shape");
      f.id = m_arid;
      f.addr = m_araddr[ADDR_W-1:6];
      f.beat = 0;
      f.ready_cycle = cycle + r_lat_min + (rnd() % (r_lat_max - r_lat_min + 1));
      rd_fly.push_back(f);
    end

    // AW: line order and fields
    if (m_awvalid && m_awready) begin
      int e;
      e = m_awid[3:0];
      if (!ent[e].busy || ent[e].aw_done) fail($sformatf("AW for entry %0d not waiting", e));
      else begin
        if (m_awid[7:4] != ent[e].gen) fail($sformatf("AW ID generation of entry %0d", e));
        if (m_awaddr != {ent[e].addr, 6'b0}) fail("AW address");
        if (m_awuser != ent[e].charge) fail("AW user is not the charged partition");
        if (!ent[e].staged) fail("AW before the line arrived");
        if (ent[e].rd_block)
          fail($sformatf("AW of line %h while the read of MSHR %0d before it lasts", ent[e].addr,
                         ent[e].rd_dep));
        for (int f = 0; f < NUM_WB; f++) begin
          if (f != e && ent[f].busy && ent[f].addr == ent[e].addr) begin
            if (ent[f].aw_done && !ent[f].b_done && !ent[f].released)
              fail($sformatf("second write of line %h in flight", ent[e].addr));
            if (ent[f].seq < ent[e].seq && !ent[f].aw_done)
              fail($sformatf("younger write of line %h passed an older one", ent[e].addr));
          end
        end
        ent[e].aw_done  = 1;
        ent[e].aw_cycle = cycle;
        aw_count[ent[e].charge]++;
        aw_q.push_back(e);
      end
      if (m_awlen != 8'd1 || m_awsize != 3'd5 || m_awburst != 2'b01) fail("AW burst shape");
    end

    // W beats in AW order; a beat may arrive before its AW
    if (m_wvalid && m_wready) begin
      w_beat_t x;
      x.data = m_wdata;
      x.strb = m_wstrb;
      x.last = m_wlast;
      x.user = m_wuser;
      wbeat_q.push_back(x);
      if (aw_q.size() == 0 && !(m_awvalid && m_awready)) n_w_before_aw++;
    end
    while (aw_q.size() > 0 && wbeat_q.size() > 0) begin
      w_beat_t x;
      x = wbeat_q.pop_front();
      begin
        int e;
        strb_t s;
        e = aw_q[0];
        s = ent[e].partial ? ent[e].strb : '1;
        if (x.strb != s[w_beat*32+:32]) fail($sformatf("W strobe of entry %0d", e));
        for (int k = 0; k < 32; k++) begin
          if (s[w_beat*32+k] && x.data[k*8+:8] != ent[e].data[w_beat*256+k*8+:8]) begin
            fail($sformatf("W data of entry %0d beat %0d byte %0d", e, w_beat, k));
            break;
          end
        end
        if (x.user != ent[e].poison) fail("W user is not the poison");
        if (x.user && ent[e].poison) n_poison_beat[w_beat]++;
        if (x.last != (w_beat == 1)) fail("W last");
        if (w_beat == 1) begin
          b_pending_t bp;
          void'(aw_q.pop_front());
          ent[e].w_done = 1;
          bp.entry = e;
          bp.ready_cycle = cycle + b_lat_min + (rnd() % (b_lat_max - b_lat_min + 1));
          bp.withheld = (ent[e].fate == FATE_LATE) || (ent[e].fate == FATE_RELEASE);
          b_q.push_back(bp);
          w_beat = 0;
        end else begin
          w_beat = 1;
        end
      end
    end

    // B; a stray B for an ID that is no longer in flight must change nothing
    if (m_bvalid && m_bready && b_stray) begin
      b_stray     = 0;
      b_cur_valid = 0;
      n_stray_b++;
    end else if (m_bvalid && m_bready) begin
      int e;
      e = b_cur_entry;
      if (ent[e].fate == FATE_OK || ent[e].fate == FATE_LATE)
        mem[ent[e].addr] = merge(
            mem_read(ent[e].addr), ent[e].data, ent[e].partial ? ent[e].strb : '1
        );
      // An error response starts a hold unless a younger write of all 64 bytes is in. A late
      // B ends only the orphaned ID, never the hold.
      if (!ent[e].released) begin
        ent[e].b_done  = 1;
        exp_done_pulse = 1;
        exp_err_pulse  = (ent[e].fate == FATE_SLVERR) && !ent[e].timed_out;
        exp_err_addr   = ent[e].addr;
        exp_err_part   = ent[e].charge;
        if (exp_err_pulse) n_slverr++;
        if (exp_err_pulse) ent[e].fail_cycle = cycle;
        if (!ent[e].timed_out && ent[e].fate != FATE_SLVERR) ent[e].ok_cycle = cycle;
        if (exp_err_pulse && !ent[e].covered) ent[e].hold = 1;
        // Waits end on an answer in time, and fail on an error response
        if (exp_err_pulse) wrec_failed(e);
        if (!ent[e].timed_out && ent[e].fate != FATE_SLVERR) begin
          for (int m = 0; m < NUM_MSHR; m++)
          if (wrec_valid[m] && wrec_entry[m] == e) wrec_valid[m] = 0;
        end
        ent[e].orphan = 0;
      end
      b_cur_valid = 0;
    end

  endtask

  // Line of a random entry of the bank, or a footprint line when no entry has held one
  function automatic line_addr_t bank_entry_line(int bank);
    int k;
    k = rnd() % NUM_WB;
    for (int j = 0; j < NUM_WB; j++) begin
      int c;
      c = (k + j) % NUM_WB;
      if (ent[c].addr[1:0] == 2'(bank)) return ent[c].addr;
    end
    return footprint_line(bank);
  endfunction

  // STIMULUS FOR THE NEXT CYCLE

  task automatic drive();
    bit         [NUM_WB-1:0] used;
    line_addr_t              used_line[NUM_BANKS];

    // Opens, at most one per bank, on distinct free entries
    used = '0;
    wb_open_valid <= '0;
    if (in_reset) begin
      hold_rel_ans <= '0;
      stage_valid <= '0;
      alloc_valid <= '0;
      ans_valid <= '0;
      fwdq_valid <= '0;
      rd_valid <= '0;
      rd_live <= '0;
      wb_dep_valid <= '0;
      for (int b = 0; b < NUM_BANKS; b++) late_dep[b] = -1;
      m_bvalid <= 1'b0;
      m_rvalid <= 1'b0;
      return;
    end
    // Victims opened in the last cycle name their MSHR now
    for (int b = 0; b < NUM_BANKS; b++) begin
      wb_dep_valid[b] <= late_dep[b] >= 0;
      wb_dep[b].idx   <= wb_idx_t'(late_wb[b]);
      wb_dep[b].mshr  <= mshr_idx_t'(late_dep[b]);
      late_dep[b] = -1;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      used_line[b] = '1;
      if (traffic_on && (chance(
              p_open
          ) || (forced_open_valid && b == forced_open_line[1:0])) &&
              stage_q[b].size() < STAGE_SLOTS) begin
        int e;
        int k;
        int p;
        bit full_strb;
        e = -1;
        k = rnd() % NUM_WB;
        for (int j = 0; j < NUM_WB; j++) begin
          int c;
          c = (k + j) % NUM_WB;
          if (e < 0 && !ent[c].busy && !used[c]) begin
            if (entry_part[c] < 0 || open_parts[entry_part[c]]) e = c;
          end
        end
        if (e >= 0) begin
          wb_open_t o;
          if (entry_part[e] >= 0) p = entry_part[e];
          else begin
            do p = rnd() % NUM_PARTS; while (!open_parts[p]);
          end
          used[e]  = 1;
          o.idx    = wb_idx_t'(e);
          o.charge = part_t'(p);
          o.rd_dep_valid = chance(p_rd_dep);
          o.rd_dep = mshr_idx_t'(rnd());
          full_strb = chance(10);
          if (forced_open_valid && b == forced_open_line[1:0]) begin
            o.addr    = forced_open_line;
            o.partial = forced_open_partial;
            full_strb = forced_open_full_strb;
            o.rd_dep_valid = forced_open_rd_dep >= 0;
            o.rd_dep = mshr_idx_t'(forced_open_rd_dep);
            forced_open_rd_dep = -1;
            forced_open_valid = 0;
          end else begin
            o.addr = footprint_line(b);
            // Separate lines per partition, so no write waits on another partition's line
            if (part_lines) o.addr[33:30] = 4'(p + 1);
            o.partial = chance(p_partial);
          end
          used_line[b]  = o.addr;
          // A victim's MSHR comes a cycle later
          if (!o.partial) begin
            if (o.rd_dep_valid) late_dep[b] = int'(o.rd_dep);
            late_wb[b] = e;
            o.rd_dep_valid = 1'b0;
          end
          ent[e].data   = rnd_line();
          // A bypass write with all 64 strobes also ends holds of its line
          ent[e].strb   = (o.partial && !full_strb) ? strb_t'({rnd(), rnd()}) : '1;
          ent[e].poison = chance(5);
          ent[e].fate   = (chance(p_slverr) || slverr_parts[p]) ? FATE_SLVERR : FATE_OK;
          if (ent[e].fate == FATE_OK && p_late != 0 && chance(p_late)) ent[e].fate = FATE_LATE;
          if (forced_open_poison && o.addr == forced_open_line) begin
            ent[e].poison = 1'b1;
            forced_open_poison = 0;
          end
          if (withhold_valid && o.addr == withhold_line) begin
            ent[e].fate = withhold_fate;
            withhold_valid = 0;
          end
          wb_open_valid[b] <= 1'b1;
          wb_open[b]       <= o;
          stage_q[b].push_back(e);
        end
      end
    end

    // Staging lines, held until taken
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit keep;
      keep = stage_valid[b] && !stage_ready[b] && rst_n;
      if (!keep) begin
        stage_valid[b] <= 1'b0;
        // The head line is offered once its entry is open
        if (stage_q[b].size() > 0 && ent[stage_q[b][0]].busy && chance(70)) begin
          int e;
          stage_line_t s;
          e = stage_q[b][0];
          s.idx    = wb_idx_t'(e);
          s.poison = ent[e].poison;
          s.strb   = ent[e].strb;
          s.data   = ent[e].data;
          stage_valid[b] <= 1'b1;
          stage[b]       <= s;
        end
      end
    end

    // MSHR unit answers (B4) to the bank requests of the cycle before. A DRAM-read request is
    // granted an MSHR only when no MSHR is busy with its line.
    ans_valid <= '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (b3_valid[b]) begin
        alloc_ans_t x;
        bit read;
        bit give;
        int m;
        read = (b3_kind[b] == ALLOC_MISS) || (b3_kind[b] == ALLOC_BYPASS_RD);
        x = '0;
        x.mref.gen = gen_t'(rnd());
        x.mref.idx = mshr_idx_t'(rnd());
        x.ans = alloc_ans_e'(1 + rnd() % 3);
        give = (b3_grant[b] == GRANT_FORCE) || (b3_grant[b] == GRANT_RANDOM && chance(p_grant));
        m = -1;
        if (read && give && line_free(b3_line[b])) m = (b3_mshr[b] >= 0) ? b3_mshr[b] : idle_mshr();
        if (m >= 0 && mshr_st[m] != MS_IDLE) m = -1;
        if (m >= 0) begin
          x.ans        = ANS_GRANT;
          x.mref.idx   = mshr_idx_t'(m);
          mshr_st[m]   = MS_PEND;
          mshr_line[m] = b3_line[b];
        end else if (read && b3_grant[b] == GRANT_FORCE) begin
          fail("forced grant found no MSHR for the line");
        end else if (!read && chance(30)) begin
          // A grant of another kind names no DRAM-read MSHR
          x.ans = ANS_GRANT;
        end
        ans_valid[b] <= 1'b1;
        ans[b]       <= x;
      end
    end

    // Bank requests (B3) of this cycle: the line opened in this cycle or the one before, a line
    // of the buffer or any line of the footprint
    alloc_valid <= '0;
    if (query_on_release && rel_pend && cycle == rel_ans_cycle && rel_ans_accept) begin
      line_addr_t a;
      a = ent[rel_cur_entry].addr;
      forced_alloc_valid[a[1:0]] = 1;
      forced_alloc_kind[a[1:0]] = ALLOC_MISS;
      forced_alloc_line[a[1:0]] = a;
      forced_alloc_grant[a[1:0]] = GRANT_REFUSE;
      forced_alloc_mshr[a[1:0]] = -1;
      query_on_release = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      b3_valid[b] = 0;
      if (forced_alloc_valid[b] || (queries_on && chance(p_alloc))) begin
        alloc_req_t x;
        int k;
        x = '0;
        x.port = port_t'(rnd());
        x.part = part_t'(rnd());
        if (forced_alloc_valid[b]) begin
          x.kind = forced_alloc_kind[b];
          x.addr = forced_alloc_line[b];
          b3_grant[b] = forced_alloc_grant[b];
          b3_mshr[b] = forced_alloc_mshr[b];
          forced_alloc_valid[b] = 0;
        end else begin
          k = rnd() % 100;
          if (chance(p_read_kind)) x.kind = chance(80) ? ALLOC_MISS : ALLOC_BYPASS_RD;
          else x.kind = OTHER_KINDS[rnd()%4];
          if (k < 35 && used_line[b] != '1) x.addr = used_line[b];
          else if (k < 50 && prev_open_line[b] != '1) x.addr = prev_open_line[b];
          else if (k < 90) x.addr = bank_entry_line(b);
          else x.addr = footprint_line(b);
          b3_grant[b] = GRANT_RANDOM;
          b3_mshr[b]  = -1;
        end
        x.is_write  = (x.kind == ALLOC_MISS) && chance(30);
        b3_valid[b] = 1;
        b3_kind[b]  = x.kind;
        b3_line[b]  = x.addr;
        alloc_valid[b] <= 1'b1;
        alloc[b]       <= x;
      end
      prev_open_line[b] = used_line[b];
    end

    // Re-queries: a waiting MSHR after a done event of a later cycle than its answer, now and
    // then a waiting one without it, or an idle MSHR asking for a line no MSHR is busy with
    fwdq_valid <= 1'b0;
    begin
      int m;
      line_addr_t a;
      m = -1;
      if (forced_q_valid) begin
        m = forced_q_m;
        a = forced_q_line;
        forced_q_valid = 0;
      end else begin
        int k;
        k = rnd() % NUM_MSHR;
        for (int j = 0; j < NUM_MSHR && m < 0; j++) begin
          int c;
          bit ask;
          c   = (k + j) % NUM_MSHR;
          ask = mshr_done_seen[c] ? chance(p_requery) : (!draining && chance(p_spurious));
          if ((queries_on || draining) && mshr_st[c] == MS_WAIT && ask) begin
            m = c;
            a = mshr_line[c];
          end
        end
        if (m < 0 && queries_on && chance(p_query)) begin
          int q;
          q = rnd() % NUM_BANKS;
          if (chance(40) && used_line[q] != '1) a = used_line[q];
          else if (chance(50)) a = bank_entry_line(q);
          else a = footprint_line(q);
          if (line_free(a)) m = idle_mshr();
        end
      end
      if (m >= 0) begin
        fwd_query_t x;
        x.idx = mshr_idx_t'(m);
        x.addr = a;
        mshr_st[m] = MS_PEND;
        mshr_line[m] = a;
        fwdq_valid <= 1'b1;
        fwdq       <= x;
      end
    end

    // Reads of the MSHRs: each flag changes now and then, or is set by a case
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (rd_live_forced) rd_live[m] <= rd_live_force[m];
      else if (chance(p_rd_live_flip)) rd_live[m] <= !rd_live[m];
    end

    // Downstream reads, one slot per partition, each held until granted
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (rd_valid[p] && rd_ready[p] && rst_n) rd_take_cycle[p] = cycle;
      if (!(rd_valid[p] && !rd_ready[p] && rst_n)) begin
        rd_valid[p] <= 1'b0;
        if (traffic_on && read_parts[p] && chance(p_read) && rd_outstanding < RD_MAX &&
            rd_part_out[p] < rd_cap[p] && cycle >= rd_take_cycle[p] + rd_gap) begin
          int id;
          id = rnd() % 256;
          if (rd_steady) while (rd_id_busy[id]) id = (id + 1) % 256;
          if (!rd_id_busy[id]) begin
            rd_cur[p].id   = M_ID_W'(id);
            rd_cur[p].addr = footprint_line(rnd() % NUM_BANKS);
            rd_cur[p].part = part_t'(p);
            rd_id_busy[id] = 1;
            rd_id_part[id] = part_t'(p);
            rd_part_out[p]++;
            rd_outstanding++;
            rd_valid[p] <= 1'b1;
            rd[p].id    <= rd_cur[p].id;
            rd[p].addr  <= rd_cur[p].addr;
            rd[p].part  <= rd_cur[p].part;
          end
        end
      end
    end

    // Firmware releases now and then
    if (p_release != 0 && rnd() % 1000 < p_release && release_safe() && any_held())
      i_cmd.release_wr_holds <= 1'b1;

    // Release answers, two cycles after the request as from the error unit
    hold_rel_ans <= '0;
    if (rel_pend && cycle == rel_ans_cycle) begin
      hold_rel_ans.valid  <= 1'b1;
      hold_rel_ans.accept <= rel_ans_accept;
      if (!rel_ans_accept) n_rel_refused++;
    end

    // DRAM ready signals
    m_awready <= (aw_period != 0) ? (cycle % aw_period == 0) : chance(p_awready);
    m_arready <= (ar_period != 0) ? (cycle % ar_period == 0) : chance(p_arready);
    m_wready  <= chance(p_wready);

    // Late B of random traffic
    if (late_after != 0) begin
      for (int i = 0; i < b_q.size(); i++) begin
        if (b_q[i].withheld && ent[b_q[i].entry].fate == FATE_LATE &&
            b_q[i].ready_cycle + late_after <= cycle) begin
          b_q[i].withheld = 0;
        end
      end
    end

    // B, one per cycle from the due writes
    if (!(m_bvalid && !m_bready && rst_n)) begin
      m_bvalid <= 1'b0;
      b_cur_valid = 0;
      if (stray_req) begin
        stray_req   = 0;
        b_stray     = 1;
        b_cur_valid = 1;
        m_bvalid <= 1'b1;
        m_bid    <= {ent[stray_entry].gen, 4'(stray_entry)};
        m_bresp  <= 2'b00;
      end
      for (int i = 0; i < b_q.size(); i++) begin
        if (!b_cur_valid && !b_q[i].withheld && b_q[i].ready_cycle <= cycle) begin
          int e;
          e = b_q[i].entry;
          b_cur_valid = 1;
          b_cur_entry = e;
          m_bvalid <= 1'b1;
          m_bid    <= {ent[e].gen, 4'(e)};
          m_bresp  <= (ent[e].fate == FATE_SLVERR) ? (chance(30) ? 2'b11 : 2'b10) : 2'b00;
          b_q.delete(i);
        end
      end
    end

    // R, beats of different reads interleaved
    if (!(m_rvalid && !m_rready && rst_n)) begin
      m_rvalid <= 1'b0;
      if (rd_fly.size() > 0 && chance(p_rvalid)) begin
        int i;
        i = rnd() % rd_fly.size();
        if (rd_steady) begin
          i = 0;
          while (i < rd_fly.size() - 1 && rd_fly[i].ready_cycle > cycle) i++;
        end
        if (rd_fly[i].ready_cycle <= cycle) begin
          m_rvalid <= 1'b1;
          m_rid    <= rd_fly[i].id;
          m_rdata  <= {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
          m_rresp  <= chance(5) ? 2'b10 : 2'b00;
          m_ruser  <= chance(5);
          m_rlast  <= (rd_fly[i].beat == 1);
          if (rd_fly[i].beat == 1) begin
            rd_id_busy[rd_fly[i].id] = 0;
            rd_part_out[rd_id_part[rd_fly[i].id]]--;
            rd_outstanding--;
            rd_fly.delete(i);
          end else begin
            rd_fly[i].beat = 1;
          end
        end
      end
    end
  endtask

  // Deliver a withheld B now
  task automatic release_late_b(int e);
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_q[i].entry == e) begin
        b_q[i].withheld = 0;
        b_q[i].ready_cycle = cycle;
      end
    end
  endtask

  task automatic drop_withheld(int e);
    for (int i = 0; i < b_q.size(); i++) begin
      if (b_q[i].entry == e) begin
        b_q.delete(i);
        break;
      end
    end
  endtask

  // CLOCKING
  // One process checks and drives every cycle. The test sequence changes knobs at the
  // falling edge.
  bit reset_end_pending = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
    end
    if (rst_n && u_dut.u_entries.timeout_found && u_dut.u_entries.b_error) n_rec_collision++;
    if (rst_n) begin
      sample ();
      dram_sample();
      if (lim_watch) limit_sample();
    end
    if (reset_end_pending) begin
      model_reset();
      in_reset = 0;
      reset_end_pending = 0;
      rst_n <= 1'b1;
    end
    i_cmd <= '0;
    drive();
  end

  task automatic step();
    @(negedge clk);
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  function automatic bit all_idle();
    for (int e = 0; e < NUM_WB; e++) if (ent[e].busy) return 0;
    for (int m = 0; m < NUM_MSHR; m++) if (fwd_exp[m] || mshr_st[m] != MS_IDLE) return 0;
    return (rd_outstanding == 0) && (rd_expect_q.size() == 0) && (rd_valid == '0) && !rel_pend;
  endfunction

  // Holds end only by firmware here, once every late B has landed
  // Waiting MSHRs keep asking after done events, so each one must end
  task automatic drain(int limit);
    int n;
    traffic_on = 0;
    queries_on = 0;
    draining = 1;
    n = 0;
    while (!all_idle() && n < limit) begin
      if (n % 64 == 63 && release_safe() && any_held() && !hold_status.busy)
        i_cmd.release_wr_holds = 1'b1;
      step();
      n++;
    end
    if (!all_idle()) fail("buffer did not drain");
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (mshr_st[m] != MS_IDLE)
        fail($sformatf("MSHR %0d still busy with line %h", m, mshr_line[m]));
    end
    if (hold_status != '0) fail("hold status not clear after the drain");
    draining = 0;
    run(4);
  endtask

  task automatic check_memory(string phase);
    int n;
    n = 0;
    foreach (mem_exp[a]) begin
      if (mem_read(a) != mem_exp[a]) begin
        fail($sformatf("%s: DRAM line %h differs from the reference", phase, a));
      end
      n++;
    end
    $display("%s: %0d lines checked", phase, n);
  endtask

  // The controller model resets with the block. Traffic is offered again in the first cycle
  // after reset.
  task automatic do_reset(int n);
    @(negedge clk);
    in_reset = 1;
    rst_n = 1'b0;
    repeat (n - 1) step();
    reset_end_pending = 1;
    step();
  endtask

  // Directed tests drive every open, read and query themselves, with no errors or stalls
  task automatic knobs_directed();
    knobs_default();
    p_open = 0;
    p_read = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_release = 0;
    p_awready = 100;
    p_wready = 100;
  endtask

  task automatic knobs_default();
    p_open = 40;
    p_partial = 30;
    p_rd_dep = 15;
    p_rd_live_flip = 2;
    rd_live_forced = 0;
    rd_live_force = '0;
    forced_open_rd_dep = -1;
    p_query = 20;
    p_alloc = 30;
    p_read_kind = 85;
    p_grant = 70;
    p_requery = 50;
    p_spurious = 2;
    p_read = 40;
    p_awready = 70;
    p_wready = 70;
    p_arready = 70;
    p_rvalid = 70;
    p_slverr = 3;
    p_rel_accept = 100;
    p_release = 3;
    slverr_parts = '0;
    forced_open_full_strb = 0;
    p_late = 0;
    late_after = 0;
    forced_open_poison = 0;
    ar_period = 0;
    aw_period = 0;
    rd_steady = 0;
    for (int p = 0; p < NUM_PARTS; p++) rd_cap[p] = RD_MAX;
    rd_gap = 0;
    b_lat_min = 2;
    b_lat_max = 30;
    r_lat_min = 4;
    r_lat_max = 40;
    open_parts = '1;
    read_parts = '1;
    for (int e = 0; e < NUM_WB; e++) entry_part[e] = -1;
    traffic_on = 1;
    queries_on = 1;
    withhold_valid = 0;
    forced_open_valid = 0;
    part_lines = 0;
  endtask

  function automatic int find_entry(line_addr_t a);
    longint best;
    int r;
    best = -1;
    r = -1;
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy && ent[e].addr == a && ent[e].seq > best) begin
        best = ent[e].seq;
        r = e;
      end
    end
    return r;
  endfunction

  // Query one line by a bank request that gets no MSHR, and return the DUT's answer
  task automatic query_line(line_addr_t a, output fwd_ans_e ans);
    request_line(a, ALLOC_MISS, GRANT_REFUSE, -1, ans);
  endtask

  // Re-query from MSHR m in the next cycle; the answer comes a cycle later
  task automatic query_from(int m, line_addr_t a, output fwd_ans_e ans);
    int seq0;
    seq0           = requery_seq;
    forced_q_valid = 1;
    forced_q_m     = m;
    forced_q_line  = a;
    while (requery_seq == seq0) step();
    ans = requery_result;
  endtask

  // Bank request of line a in the next cycle, with the MSHR unit's answer chosen by grant
  task automatic request_line(line_addr_t a, alloc_kind_e kind, grant_e grant, int m,
                              output fwd_ans_e ans);
    int b;
    int seq0;
    b                     = int'(a[1:0]);
    seq0                  = bank_seq[b];
    forced_alloc_valid[b] = 1;
    forced_alloc_kind[b]  = kind;
    forced_alloc_line[b]  = a;
    forced_alloc_grant[b] = grant;
    forced_alloc_mshr[b]  = m;
    while (bank_seq[b] == seq0) step();
    ans = bank_result[b];
  endtask

  // WRITE TIMEOUT WITH A LATE B (design review row 10) AND HOLD RELEASE
  task automatic test_timeout();
    line_addr_t line_a;
    line_addr_t line_b;
    int         first;
    int         second;
    fwd_ans_e   ans;
    int         t0;

    $display("timeout: late B must not overwrite a later write of the line");
    knobs_default();
    p_release = 0;
    p_open = 0;
    p_read = 0;
    p_query = 0;
    p_slverr = 0;
    b_lat_max = 6;
    queries_on = 0;
    i_cfg.wr_timeout = 16'd64;
    line_a = line_addr_t'({24'h0A_0B0C, 8'h11, 2'd1});
    line_b = line_addr_t'({24'h0A_0B0D, 8'h22, 2'd2});

    // First write of line A, its B withheld by the controller
    withhold_valid = 1;
    withhold_line = line_a;
    withhold_fate = FATE_LATE;
    forced_open_valid = 1;
    forced_open_line = line_a;
    forced_open_partial = 0;
    t0 = timeouts_seen;
    run(120);
    first = -1;
    for (int e = 0; e < NUM_WB; e++) if (ent[e].busy && ent[e].addr == line_a) first = e;
    if (first < 0 || !ent[first].aw_done) fail("first write of line A not issued");
    if (timeouts_seen != t0 + 1) fail("first write of line A did not time out");
    query_line(line_a, ans);
    if (ans != FWD_HELD) fail($sformatf("held line answered %s", ans.name()));

    // Second, newer write of line A: it must wait for the late B
    forced_open_valid = 1;
    forced_open_line = line_a;
    forced_open_partial = 0;
    run(3);
    second = find_entry(line_a);
    if (second == first || second < 0) fail("second write of line A not opened");
    run(200);
    if (ent[second].aw_done) fail("second write of line A issued while the first is held");
    query_line(line_a, ans);
    if (ans != FWD_DATA) fail($sformatf("newer full write answered %s", ans.name()));
    run(10);

    // Late B lands the old data, then the second write goes out
    release_late_b(first);
    run(100);
    if (!ent[second].aw_done && ent[second].busy) fail("second write of line A never issued");
    drain(2000);
    if (mem_read(line_a) != ent[second].data) fail("late first write overwrote the second write");

    // Partial write behind a hold answers HELD, and a firmware release frees the line
    withhold_valid = 1;
    withhold_line = line_b;
    withhold_fate = FATE_RELEASE;
    forced_open_valid = 1;
    forced_open_line = line_b;
    forced_open_partial = 0;
    traffic_on = 1;
    run(120);
    first = find_entry(line_b);
    if (first < 0 || !ent[first].hold) fail("write of line B not held");
    forced_open_valid = 1;
    forced_open_line = line_b;
    forced_open_partial = 1;
    run(3);
    second = find_entry(line_b);
    query_line(line_b, ans);
    if (ans != FWD_HELD) fail($sformatf("partial write behind a hold answered %s", ans.name()));
    run(50);
    if (ent[second].aw_done) fail("partial write of line B issued while held");
    i_cmd.release_wr_holds = 1'b1;
    step();
    drop_withheld(first);
    run(100);
    if (ent[first].busy) fail("released hold not freed");
    if (!ent[second].aw_done && ent[second].busy) fail("write after release never issued");
    drain(2000);
    check_memory("timeout");
    i_cfg.wr_timeout = '0;
  endtask

  // REGULATOR LIMITS AND GUARANTEE
  task automatic test_regulator();
    int w;
    int c0;
    int c1;
    int r2;
    int exp_lines;

    $display("regulator: limited partitions against their rate");
    knobs_default();
    p_open = 90;
    p_partial = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_awready = 100;
    p_wready = 100;
    p_arready = 100;
    p_rvalid = 100;
    b_lat_min = 1;
    b_lat_max = 4;
    r_lat_min = 2;
    r_lat_max = 8;
    p_read = 90;
    open_parts = 8'b0000_0011;
    read_parts = 8'b0000_0101;
    for (int e = 0; e < NUM_WB; e++) entry_part[e] = (e < 8) ? 0 : 1;
    part_lines = 1;
    // Partition 1 writes at 32 lines per 256 cycles, burst 4; partition 2 reads at 16
    i_cfg.table_active[1].reg_rate = 8'd32;
    i_cfg.table_active[1].reg_burst = 8'd4;
    i_cfg.table_active[2].reg_rate = 8'd16;
    i_cfg.table_active[2].reg_burst = 8'd2;
    run(1000);
    for (int p = 0; p < NUM_PARTS; p++) begin
      aw_count[p] = 0;
      ar_count[p] = 0;
    end
    w = 4096;
    run(w);
    c0 = aw_count[0];
    c1 = aw_count[1];
    r2 = ar_count[2];
    exp_lines = w * 32 / 256;
    $display("regulator: partition 1 wrote %0d lines in %0d cycles (rate %0d)", c1, w, exp_lines);
    if (c1 > exp_lines + 4 + 3 || c1 < exp_lines - 8) fail("partition 1 write rate off its limit");
    exp_lines = w * 16 / 256;
    $display("regulator: partition 2 read %0d lines in %0d cycles (rate %0d)", r2, w, exp_lines);
    if (r2 > exp_lines + 2 + 3 || r2 < exp_lines - 8) fail("partition 2 read rate off its limit");
    $display("regulator: unlimited partition 0 wrote %0d lines and read %0d", c0, ar_count[0]);
    if (c0 < 2 * c1) fail("unlimited partition 0 held back");
    // Partition 0's reads have their own slot and never wait behind partition 2's limit
    if (ar_count[0] < 4 * r2) fail("reads of partition 0 held back by partition 2's limit");
    drain(4000);

    // Guarantee: partition 3 gets its minimum while AW is the bottleneck
    $display("regulator: guaranteed minimum under a congested AW channel");
    knobs_default();
    p_open = 90;
    p_partial = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_read = 0;
    p_wready = 100;
    b_lat_min = 1;
    b_lat_max = 3;
    aw_period = 8;
    open_parts = 8'b0000_1111;
    // AW takes 16 lines per 128 cycles. Round-robin alone would give partition 3 a quarter of
    // them, its minimum asks for half.
    for (int e = 0; e < NUM_WB; e++) entry_part[e] = (e < 12) ? (e % 3) : 3;
    part_lines = 1;
    i_cfg.table_active[1].reg_rate = 8'd0;
    i_cfg.table_active[2].reg_rate = 8'd0;
    i_cfg.table_active[3].reg_min = 8'd16;
    run(1000);
    for (int p = 0; p < NUM_PARTS; p++) aw_count[p] = 0;
    run(w);
    exp_lines = w * 16 / 256;
    $display("regulator: partition 3 wrote %0d of %0d lines (minimum %0d)", aw_count[3],
             aw_count[0] + aw_count[1] + aw_count[2] + aw_count[3], exp_lines);
    if (aw_count[3] < exp_lines * 9 / 10) fail("partition 3 did not get its guaranteed minimum");
    if (aw_count[0] == 0 || aw_count[1] == 0 || aw_count[2] == 0) fail("a partition starved");
    if (aw_count[3] > exp_lines * 3 / 2) fail("partition 3 took more than its minimum and share");
    drain(4000);
    cfg_default();
  endtask

  // GUARANTEED MINIMUM
  // The controller takes one AR every two cycles and every reading partition always has a read
  // offered, up to its reservation of reads in flight. Each partition must be served reg_min
  // times per 256 cycles of the window, less at most one bucket of reg_min, and no AR slot may
  // go unused. A window may begin with cycles in which the controller takes no AR: the
  // partitions wait through them and keep what they gain.
  localparam int unsigned GUAR_START = 3000;

  task automatic guarantee_run(string name, int unsigned min_lines[NUM_PARTS],
                               int unsigned cap[NUM_PARTS], int unsigned gap, int unsigned window,
                               int unsigned stall);
    int unsigned sum;
    int unsigned served;
    int unsigned backlog_max;
    sum = 0;
    for (int p = 0; p < NUM_PARTS; p++) sum += min_lines[p];
    if (sum > 128) fail($sformatf("%s: reg_min sum %0d is above 128", name, sum));
    $display("guarantee %s: reg_min sum %0d, %0d cycles after %0d, read gap %0d, stall %0d",
             name, sum, window, GUAR_START, gap, stall);

    knobs_default();
    p_open = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_release = 0;
    p_read = 100;
    p_rvalid = 100;
    r_lat_min = 12;
    r_lat_max = 12;
    ar_period = 2;
    rd_steady = 1;
    rd_gap = gap;
    read_parts = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      i_cfg.table_active[p].reg_min = 8'(min_lines[p]);
      i_cfg.table_active[p].reg_rate = 8'd0;
      rd_cap[p] = cap[p];
      read_parts[p] = (cap[p] != 0);
    end
    run(GUAR_START);

    for (int p = 0; p < NUM_PARTS; p++) ar_count[p] = 0;
    ar_idle_slots = 0;
    backlog_max = 0;
    ar_period = 0;
    p_arready = 0;
    for (int c = 0; c < window; c++) begin
      if (c == stall) ar_period = 2;
      step();
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (int'(u_dut.u_regulator.guar_tok_r[p]) > backlog_max)
          backlog_max = int'(u_dut.u_regulator.guar_tok_r[p]);
      end
    end

    served = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      int unsigned target;
      served += ar_count[p];
      if (!read_parts[p]) continue;
      target = min_lines[p] * window / 256;
      $display("guarantee %s: partition %0d reg_min %0d served %0d, target %0d", name, p,
               min_lines[p], ar_count[p], target);
      if (ar_count[p] + min_lines[p] < target)
        fail($sformatf("%s: partition %0d served %0d times, below %0d less its reg_min %0d",
                       name, p, ar_count[p], target, min_lines[p]));
    end
    $display("guarantee %s: %0d ARs in %0d slots, %0d slots unused, largest bucket %0d", name,
             served, (window - stall) / 2, ar_idle_slots, backlog_max);
    if (ar_idle_slots != 0) fail($sformatf("%s: %0d AR slots unused", name, ar_idle_slots));
    if (backlog_max >= 255) fail($sformatf("%s: a guarantee bucket reached its top", name));
    drain(4000);
    cfg_default();
  endtask

  task automatic test_guarantee();
    int unsigned min_lines[NUM_PARTS];
    int unsigned cap[NUM_PARTS];

    // One partition barely guaranteed beside three that share the rest unevenly, reg_min sum 128
    min_lines = '{1, 42, 42, 43, 0, 0, 0, 0};
    cap = '{2, 9, 9, 9, 0, 0, 0, 0};
    guarantee_run("uneven", min_lines, cap, 0, 40_960, 0);
    guarantee_run("uneven, slot refill", min_lines, cap, 1, 40_960, 0);

    // Every partition reading, six at 18 and one at 19
    min_lines = '{1, 18, 18, 19, 18, 18, 18, 18};
    cap = '{2, 4, 4, 4, 4, 4, 4, 4};
    guarantee_run("eight, slot refill", min_lines, cap, 1, 40_960, 0);
    guarantee_run("eight, slow refill", min_lines, cap, 2, 40_960, 0);

    // Three partitions wait through a stall of the controller beside five without a guarantee,
    // which share the slots that the three leave
    min_lines = '{0, 24, 24, 24, 0, 0, 0, 0};
    cap = '{4, 9, 9, 9, 4, 4, 4, 4};
    guarantee_run("stall", min_lines, cap, 1, 6144, 2048);
  endtask

  // LIMIT OVER THE GUARANTEE
  task automatic limit_sample();
    if (u_dut.u_regulator.o_rd_fire || u_dut.u_regulator.o_wr_grant)
      lim_grant_cycles[u_dut.u_regulator.o_part].push_back(cycle);
    if (m_arvalid && m_arready) lim_port_cycles[m_aruser].push_back(cycle);
    if (m_awvalid && m_awready) lim_port_cycles[m_awuser].push_back(cycle);
  endtask

  // Every window of the run against the interface specification (Regulator): at most
  // burst + ceil(rate x W / 256) requests in W cycles, a burst of 0 counting as 1. The limit
  // grows with W, so the shortest window that holds j requests decides for every j.
  task automatic limit_check(string name, string where, int p, int unsigned rate,
                             int unsigned burst, longint unsigned cycles[$],
                             longint unsigned length);
    int unsigned depth;
    int n;
    int most;
    int excess;
    int bad_count;
    longint unsigned bad_span;
    longint unsigned bad_from;
    longint unsigned bad_limit;

    depth = (burst == 0) ? 1 : burst;
    n = cycles.size();
    excess = 0;
    for (int j = 1; j <= n; j++) begin
      longint unsigned span;
      longint unsigned from;
      longint unsigned limit;
      span = '1;
      from = 0;
      for (int i = 0; i + j <= n; i++) begin
        if (cycles[i+j-1] - cycles[i] + 1 < span) begin
          span = cycles[i+j-1] - cycles[i] + 1;
          from = cycles[i];
        end
      end
      limit = depth + (rate * span + 255) / 256;
      if (j > limit && j - int'(limit) > excess) begin
        excess    = j - int'(limit);
        bad_count = j;
        bad_span  = span;
        bad_from  = from;
        bad_limit = limit;
      end
    end

    // Windows of 256 cycles
    most = 0;
    for (int i = 0, k = 0; i < n; i++) begin
      while (k < n && cycles[k] < cycles[i] + 256) k++;
      if (k - i > most) most = k - i;
    end

    $display("limit %s: partition %0d %s %0d in %0d cycles (limit %0d), %0d in 256 (limit %0d)",
             name, p, where, n, length, depth + (rate * length + 255) / 256, most, depth + rate);
    if (excess > 0)
      fail($sformatf("%s: partition %0d %s %0d in %0d cycles from cycle %0d, limit %0d", name, p,
                     where, bad_count, bad_span, bad_from, bad_limit));
  endtask

  // Partitions read, and those of writers also write, on the timing of guarantee_run. The
  // record starts with the configuration and runs for LIMIT_SETTLE cycles, then a stall of the
  // controller's AR channel, then the rest of the window. Served counts are shown for the window
  // after LIMIT_SETTLE.
  localparam int unsigned LIMIT_SETTLE = 1000;

  // With check_share set, a limited partition with a guarantee must be served reg_min x W / 256
  // times in the window less one bucket of reg_min, as in guarantee_run.
  task automatic limit_run(string name, int unsigned min_lines[NUM_PARTS],
                           int unsigned rate[NUM_PARTS], int unsigned burst[NUM_PARTS],
                           int unsigned cap[NUM_PARTS], bit [NUM_PARTS-1:0] writers,
                           int unsigned gap, int unsigned window, int unsigned stall,
                           bit check_share = 0);
    longint unsigned start;
    longint unsigned stall_end;
    int writer_list[$];

    for (int p = 0; p < NUM_PARTS; p++) begin
      i_cfg.table_active[p].reg_min   = 8'(min_lines[p]);
      i_cfg.table_active[p].reg_rate  = 8'(rate[p]);
      i_cfg.table_active[p].reg_burst = 8'(burst[p]);
    end
    knobs_default();
    p_open = (writers != '0) ? 90 : 0;
    p_partial = 0;
    p_rd_dep = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_release = 0;
    p_awready = 100;
    p_wready = 100;
    b_lat_min = 1;
    b_lat_max = 4;
    p_read = 100;
    p_rvalid = 100;
    r_lat_min = 12;
    r_lat_max = 12;
    ar_period = 2;
    rd_steady = 1;
    rd_gap = gap;
    read_parts = '0;
    open_parts = writers;
    part_lines = 1;
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd_cap[p] = cap[p];
      read_parts[p] = (cap[p] != 0);
      if (writers[p]) writer_list.push_back(p);
    end
    for (int e = 0; e < NUM_WB; e++)
      entry_part[e] = (writer_list.size() != 0) ? writer_list[e%writer_list.size()] : -1;

    for (int p = 0; p < NUM_PARTS; p++) begin
      lim_grant_cycles[p].delete();
      lim_port_cycles[p].delete();
    end
    lim_watch = 1;
    start = cycle;
    run(LIMIT_SETTLE);

    for (int p = 0; p < NUM_PARTS; p++) begin
      ar_count[p] = 0;
      aw_count[p] = 0;
    end
    if (stall != 0) begin
      ar_period = 0;
      p_arready = 0;
      run(stall);
      ar_period = 2;
    end
    stall_end = cycle;
    run(window - stall);
    lim_watch = 0;

    for (int p = 0; p < NUM_PARTS; p++) begin
      if (cap[p] == 0 && !writers[p]) continue;
      $display("limit %s: partition %0d reg_min %0d rate %0d burst %0d served %0d in %0d cycles",
               name, p, min_lines[p], rate[p], burst[p], ar_count[p] + aw_count[p], window);
      if (rate[p] == 0) continue;
      $display("limit %s: partition %0d reg_min share %0d, limit %0d", name, p,
               min_lines[p] * window / 256,
               ((burst[p] == 0) ? 1 : burst[p]) + (rate[p] * window + 255) / 256);
      if (stall != 0) begin
        int after;
        after = 0;
        foreach (lim_port_cycles[p][i]) begin
          if (lim_port_cycles[p][i] >= stall_end && lim_port_cycles[p][i] < stall_end + 512) begin
            after++;
          end
        end
        $display("limit %s: partition %0d issued %0d in the 512 cycles after the stall", name, p,
                 after);
      end
      limit_check(name, "granted", p, rate[p], burst[p], lim_grant_cycles[p], cycle - start);
      limit_check(name, "issued", p, rate[p], burst[p], lim_port_cycles[p], cycle - start);
      // A partition held far below its rate would pass those checks without testing them
      if (2 * 256 * (ar_count[p] + aw_count[p]) < rate[p] * (window - stall))
        fail($sformatf("%s: partition %0d served %0d times, below half its rate", name, p,
                       ar_count[p] + aw_count[p]));
      if (check_share && min_lines[p] != 0) begin
        int unsigned need;
        need = min_lines[p] * window / 256 - min_lines[p];
        if (ar_count[p] + aw_count[p] < need)
          fail($sformatf("%s: partition %0d served %0d times, below %0d (reg_min %0d less %0d)",
                         name, p, ar_count[p] + aw_count[p], need, min_lines[p], min_lines[p]));
      end
    end
    drain(4000);
    cfg_default();
  endtask

  task automatic test_limit_guarantee();
    int unsigned min_lines[NUM_PARTS];
    int unsigned rate[NUM_PARTS];
    int unsigned burst[NUM_PARTS];
    int unsigned cap[NUM_PARTS];

    // A guarantee above, at and below the rate, beside an unlimited partition
    rate = '{0, 16, 0, 0, 0, 0, 0, 0};
    burst = '{0, 2, 0, 0, 0, 0, 0, 0};
    cap = '{9, 9, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 32, 0, 0, 0, 0, 0, 0};
    limit_run("min above rate", min_lines, rate, burst, cap, '0, 0, 4096, 0);
    min_lines = '{0, 16, 0, 0, 0, 0, 0, 0};
    limit_run("min at rate", min_lines, rate, burst, cap, '0, 0, 4096, 0);
    rate = '{0, 32, 0, 0, 0, 0, 0, 0};
    burst = '{0, 4, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 8, 0, 0, 0, 0, 0, 0};
    limit_run("min below rate", min_lines, rate, burst, cap, '0, 0, 4096, 0);

    // The guarantee bucket of the waiting partition fills through a long AR stall
    rate = '{0, 16, 0, 0, 0, 0, 0, 0};
    burst = '{0, 2, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 16, 0, 0, 0, 0, 0, 0};
    limit_run("stall", min_lines, rate, burst, cap, '0, 0, 4096, 3000);

    // Reads and writes of both partitions
    rate = '{0, 24, 0, 0, 0, 0, 0, 0};
    burst = '{0, 3, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 48, 0, 0, 0, 0, 0, 0};
    cap = '{4, 4, 0, 0, 0, 0, 0, 0};
    limit_run("writes", min_lines, rate, burst, cap, 8'b0000_0011, 0, 4096, 0);

    // Alone, with a pause before each read, so reads meet the ready held by the last read's
    // partition
    rate = '{0, 8, 0, 0, 0, 0, 0, 0};
    burst = '{0, 0, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 64, 0, 0, 0, 0, 0, 0};
    cap = '{0, 4, 0, 0, 0, 0, 0, 0};
    limit_run("alone", min_lines, rate, burst, cap, '0, 3, 4096, 0);

    // A rate at or above reg_min beside saturating partitions, reg_min sum 128. Partition 1
    // must get its reg_min share, the second time from a bucket of depth 1.
    min_lines = '{0, 20, 36, 36, 36, 0, 0, 0};
    cap = '{0, 9, 9, 9, 9, 0, 0, 0};
    rate = '{0, 40, 0, 0, 0, 0, 0, 0};
    burst = '{0, 4, 0, 0, 0, 0, 0, 0};
    limit_run("rate 40 at a sum of 128", min_lines, rate, burst, cap, '0, 1, 40_960, 0, 1);
    rate = '{0, 20, 0, 0, 0, 0, 0, 0};
    burst = '{0, 1, 0, 0, 0, 0, 0, 0};
    limit_run("rate 20 at a sum of 128", min_lines, rate, burst, cap, '0, 1, 40_960, 0, 1);
  endtask

  // Buckets of depth 1 (reg_burst 1 and 0) and 2 with reg_rate equal to reg_min, so the
  // partition meets its guarantee only if its bucket passes its whole rate. limit_run checks
  // every window of every width against the limit, for the grants and at the master port.
  task automatic test_limit_depth();
    int unsigned min_lines[NUM_PARTS];
    int unsigned rate[NUM_PARTS];
    int unsigned burst[NUM_PARTS];
    int unsigned cap[NUM_PARTS];

    // Alone, so the token waits only for the choice a cycle ahead and the controller's credit
    rate = '{0, 43, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 43, 0, 0, 0, 0, 0, 0};
    cap = '{0, 9, 0, 0, 0, 0, 0, 0};
    burst = '{0, 0, 0, 0, 0, 0, 0, 0};
    limit_run("depth 0 alone", min_lines, rate, burst, cap, '0, 1, 10_240, 0, 1);
    burst = '{0, 1, 0, 0, 0, 0, 0, 0};
    limit_run("depth 1 alone", min_lines, rate, burst, cap, '0, 1, 10_240, 0, 1);

    // The highest rate whose token may still wait one cycle for the controller, which takes an
    // AR in every second cycle here, and issue in the next without loss
    rate = '{0, 85, 0, 0, 0, 0, 0, 0};
    min_lines = '{0, 85, 0, 0, 0, 0, 0, 0};
    limit_run("depth 1 alone at rate 85", min_lines, rate, burst, cap, '0, 1, 10_240, 0, 1);

    // Beside three saturating partitions, reg_min sum 128
    min_lines = '{0, 20, 36, 36, 36, 0, 0, 0};
    cap = '{0, 9, 9, 9, 9, 0, 0, 0};
    rate = '{0, 20, 0, 0, 0, 0, 0, 0};
    burst = '{0, 2, 0, 0, 0, 0, 0, 0};
    limit_run("depth 2 at a sum of 128", min_lines, rate, burst, cap, '0, 1, 40_960, 0, 1);
    burst = '{0, 1, 0, 0, 0, 0, 0, 0};
    limit_run("depth 1 at a sum of 128", min_lines, rate, burst, cap, '0, 1, 40_960, 0, 1);
    burst = '{0, 0, 0, 0, 0, 0, 0, 0};
    limit_run("depth 0 at a sum of 128", min_lines, rate, burst, cap, '0, 1, 40_960, 0, 1);
  endtask

  // A partition alone with a pause before each read, so its bucket is full when the controller
  // stalls. Reads granted before and during the stall wait in the master's AR queue and issue
  // after it beside the refilled bucket, which the window limit at the port does not allow.
  task automatic test_limit_stale();
    int unsigned min_lines[NUM_PARTS];
    int unsigned rate[NUM_PARTS];
    int unsigned burst[NUM_PARTS];
    int unsigned cap[NUM_PARTS];

    min_lines = '{default: 0};
    rate = '{0, 16, 0, 0, 0, 0, 0, 0};
    cap = '{0, 9, 0, 0, 0, 0, 0, 0};
    burst = '{0, 1, 0, 0, 0, 0, 0, 0};
    limit_run("stale reads", min_lines, rate, burst, cap, '0, 20, 4096, 3000);
  endtask

  // ERROR RECORDS AND WUSER POISON
  task automatic open_line(line_addr_t a, bit poison, bit hold, fate_e fate);
    if (hold) begin
      withhold_valid = 1;
      withhold_line  = a;
      withhold_fate  = fate;
    end
    forced_open_valid   = 1;
    forced_open_line    = a;
    forced_open_partial = 0;
    forced_open_poison  = poison;
    while (forced_open_valid) step();
    step();
  endtask

  function automatic int b_index(int e);
    for (int i = 0; i < b_q.size(); i++) if (b_q[i].entry == e) return i;
    return -1;
  endfunction

  task automatic test_err_events();
    line_addr_t a;
    line_addr_t b;
    int ea;
    int eb;
    int r0;
    int t0;
    int p0;
    int p1;
    int n;

    $display("errors: error response, timeout, poisoned line");
    knobs_default();
    p_open = 0;
    p_read = 0;
    p_query = 0;
    queries_on = 0;
    p_slverr = 0;
    p_awready = 100;
    p_wready = 100;
    b_lat_min = 2;
    b_lat_max = 6;
    i_cfg.wr_timeout = 16'd40;
    run(10);

    // Error response: one record with the line and the charged partition
    r0 = n_rec_resp;
    a  = line_addr_t'({24'h0C_0001, 8'h10, 2'd0});
    open_line(a, 0, 1, FATE_SLVERR);
    run(60);
    if (n_rec_resp != r0 + 1)
      fail($sformatf("%0d error response records, want 1", n_rec_resp - r0));

    // Timeout: one record, and the late B makes none
    t0 = n_rec_timeout;
    r0 = n_rec_resp;
    a  = line_addr_t'({24'h0C_0002, 8'h20, 2'd1});
    open_line(a, 0, 1, FATE_LATE);
    run(80);
    ea = find_entry(a);
    if (n_rec_timeout != t0 + 1) fail("write timeout not recorded");
    if (ea >= 0) release_late_b(ea);
    run(40);
    if (n_rec_timeout != t0 + 1 || n_rec_resp != r0) fail("late B made a record");
    if (!ent[ea].hold) fail("late B ended the hold");
    release_all();

    // Poisoned line: WUSER on both beats
    p0 = n_poison_beat[0];
    p1 = n_poison_beat[1];
    a  = line_addr_t'({24'h0C_0003, 8'h30, 2'd2});
    open_line(a, 1, 0, FATE_OK);
    run(40);
    if (n_poison_beat[0] != p0 + 1 || n_poison_beat[1] != p1 + 1)
      fail("poisoned line not sent with WUSER on both beats");

    // An error response in the cycle a timeout is due, at several offsets around the deadline.
    // The failing write goes out later, so its own deadline is far away.
    b_lat_min = 200;
    b_lat_max = 200;
    for (int d = -3; d <= 6; d++) begin
      int ib;
      t0 = n_rec_timeout;
      r0 = n_rec_resp;
      a  = line_addr_t'({24'h0D_0000 + 24'(d + 8), 8'h40, 2'd0});
      b  = line_addr_t'({24'h0E_0000 + 24'(d + 8), 8'h50, 2'd1});
      open_line(a, 0, 1, FATE_LATE);
      run(10);
      open_line(b, 0, 1, FATE_SLVERR);
      ea = find_entry(a);
      eb = find_entry(b);
      n  = 0;
      while (!(ent[ea].w_done && ent[eb].w_done) && n < 30) begin
        step();
        n++;
      end
      ib = b_index(eb);
      if (!ent[ea].w_done || !ent[eb].w_done || ib < 0) begin
        fail("collision writes not sent");
      end else begin
        // The second write fails with an error response at the chosen cycle
        b_q[ib].ready_cycle = ent[ea].aw_cycle + longint'(i_cfg.wr_timeout) + longint'(d);
      end
      run(80);
      if (n_rec_timeout != t0 + 1 || n_rec_resp != r0 + 1)
        fail($sformatf(
             "offset %0d: %0d timeout and %0d response records",
             d,
             n_rec_timeout - t0,
             n_rec_resp - r0
             ));
      release_late_b(ea);
      run(20);
      release_all();
    end
    b_lat_min = 2;
    b_lat_max = 6;
    $display("errors: %0d cycles with a timeout and an error response", n_rec_collision);
    if (n_rec_collision == 0) fail("no timeout met an error response");
    drain(2000);

    // Random traffic with error responses, late B and timeouts
    $display("errors: random traffic");
    knobs_default();
    p_slverr = 15;
    p_late = 10;
    late_after = 120;
    b_lat_min = 2;
    b_lat_max = 20;
    i_cfg.wr_timeout = 16'd60;
    run(10000);
    drain(8000);
    check_memory("errors");
    i_cfg.wr_timeout = '0;
    $display("errors: records response %0d timeout %0d, collisions %0d, poisoned beats %0d %0d",
             n_rec_resp, n_rec_timeout, n_rec_collision, n_poison_beat[0], n_poison_beat[1]);
    if (n_rec_resp < 100 || n_rec_timeout < 50 || n_poison_beat[0] < 20)
      fail("too few error records or poisoned lines");
    if (n_poison_beat[0] != n_poison_beat[1]) fail("poison on one beat of a line only");
  endtask


  // WRITE HOLDS (design review rows 15 and 16)
  // Open one write of a line and wait until it is in the buffer
  task automatic open_write(line_addr_t a, bit partial, bit full_strb, fate_e fate);
    traffic_on            = 1;
    withhold_valid        = 1;
    withhold_line         = a;
    withhold_fate         = fate;
    forced_open_valid     = 1;
    forced_open_line      = a;
    forced_open_partial   = partial;
    forced_open_full_strb = full_strb;
    while (forced_open_valid) step();
    step();
  endtask

  task automatic expect_answer(line_addr_t a, fwd_ans_e exp, string what);
    fwd_ans_e ans;
    query_line(a, ans);
    if (ans != exp)
      fail($sformatf("%s: line %h answered %s, expected %s", what, a, ans.name(), exp.name()));
  endtask

  // Waits up to limit cycles for one event of entry e
  typedef enum {
    EV_AW,
    EV_W,
    EV_B,
    EV_TIMEOUT
  } entry_event_e;

  function automatic bit entry_seen(int e, entry_event_e ev);
    case (ev)
      EV_AW:   return ent[e].aw_done;
      EV_W:    return ent[e].w_done;
      EV_B:    return ent[e].b_done;
      default: return ent[e].timed_out;
    endcase
  endfunction

  task automatic wait_entry(int e, entry_event_e ev, int limit, string missing);
    int n;
    n = 0;
    while (!entry_seen(e, ev) && n < limit) begin
      step();
      n++;
    end
    if (!entry_seen(e, ev)) fail($sformatf("%s of entry %0d %s", ev.name(), e, missing));
  endtask

  task automatic wait_until_b(int e, int limit);
    wait_entry(e, EV_B, limit, "never came");
  endtask

  task automatic wait_until_aw(int e, int limit);
    wait_entry(e, EV_AW, limit, "not issued");
  endtask

  task automatic wait_until_timeout(int e, int limit);
    wait_entry(e, EV_TIMEOUT, limit, "did not come");
  endtask

  task automatic wait_release_idle(int limit);
    int n;
    n = 0;
    do begin
      step();
      n++;
    end while ((hold_status.busy || rel_pend) && n < limit);
    if (hold_status.busy) fail("release never finished");
  endtask

  task automatic release_all();
    if (!release_safe()) fail("release asked for while a late B is on its way");
    i_cmd.release_wr_holds = 1'b1;
    wait_release_idle(200);
    run(4);
  endtask

  task automatic test_holds();
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    line_addr_t w;
    line_addr_t v;
    line_addr_t u;
    int         ex;
    int         ey;
    int         ez;
    int         ew;
    int         ev;
    int         eu;
    int         f;
    int         r0;

    $display("holds: failed and timed-out writes hold their line");
    knobs_directed();
    b_lat_min = 30;
    b_lat_max = 30;
    i_cfg.wr_timeout = 16'd64;
    x = line_addr_t'({24'h0B_0001, 8'h10, 2'd0});
    y = line_addr_t'({24'h0B_0002, 8'h20, 2'd1});
    z = line_addr_t'({24'h0B_0003, 8'h30, 2'd2});
    w = line_addr_t'({24'h0B_0004, 8'h40, 2'd3});
    v = line_addr_t'({24'h0B_0005, 8'h50, 2'd0});
    u = line_addr_t'({24'h0B_0006, 8'h60, 2'd1});
    run(10);

    // SLVERR on a strobed bypass write while a miss of the line waits for it
    r0 = n_rec_resp;
    open_write(x, 1, 0, FATE_SLVERR);
    ex = find_entry(x);
    run(6);
    expect_answer(x, FWD_WAIT, "bypass write in flight");
    wait_until_b(ex, 200);
    run(2);
    expect_answer(x, FWD_HELD, "after its error response");
    if (n_rec_resp != r0 + 1) fail("error response not recorded as lost data");
    if (!hold_status.held[ex]) fail("hold not shown in the status");
    run(200);
    if (!ent[ex].busy) fail("held entry freed without a full write or a release");
    expect_answer(x, FWD_HELD, "200 cycles later");

    // A repeated B for the held write's ID is dropped: no done event, the hold stays
    r0 = n_stray_b;
    stray_entry = ex;
    stray_req = 1;
    run(4);
    if (n_stray_b != r0 + 1) fail("stray B not sent");
    if (!hold_status.held[ex]) fail("hold ended by a stray B");
    expect_answer(x, FWD_HELD, "after a stray B");

    // Dropped B on a strobed bypass write
    open_write(y, 1, 0, FATE_RELEASE);
    ey = find_entry(y);
    run(6);
    expect_answer(y, FWD_WAIT, "bypass write waiting for its B");
    wait_until_timeout(ey, 200);
    run(2);
    expect_answer(y, FWD_HELD, "after its timeout");

    // A full line ends the error hold and goes out at once
    open_write(x, 0, 0, FATE_OK);
    f = find_entry(x);
    expect_answer(x, FWD_DATA, "full write behind an error hold");
    run(20);
    if (ent[ex].busy) fail("error hold not ended by a full write");
    if (!ent[f].aw_done) fail("full write did not go out after ending the hold");
    wait_until_b(f, 200);
    run(4);
    expect_answer(x, FWD_NONE, "after the full write");
    if (mem_read(x) != ent[f].data) fail("full write after a hold not in DRAM");

    // A full line ends the timeout hold but waits for the orphaned ID
    open_write(y, 0, 0, FATE_OK);
    f = find_entry(y);
    run(10);
    if (hold_status.held[ey]) fail("timeout hold not ended by a full write");
    expect_answer(y, FWD_DATA, "full write behind an orphaned write");
    run(100);
    if (ent[f].aw_done) fail("full write issued while the old write's ID is orphaned");
    i_cmd.release_wr_holds = 1'b1;
    step();
    run(20);
    if (ent[ey].busy) fail("lone orphan not dropped by the release command");
    if (!ent[f].aw_done) fail("full write did not go out after the orphan release");
    wait_until_b(f, 200);

    // A full line that arrives before the older write fails keeps a hold from starting
    b_lat_min = 60;
    b_lat_max = 60;
    open_write(z, 0, 0, FATE_SLVERR);
    ez = find_entry(z);
    run(8);
    if (!ent[ez].aw_done) fail("first write of line z not issued");
    open_write(z, 0, 0, FATE_OK);
    b_lat_min = 30;
    b_lat_max = 30;
    open_write(z, 1, 0, FATE_OK);
    wait_until_b(ez, 200);
    run(2);
    if (hold_status.held[ez]) fail("hold started behind a younger full write");
    expect_answer(z, FWD_WAIT, "partial write behind a covered failure");
    drain(2000);
    expect_answer(z, FWD_NONE, "after the writes of line z");

    // A bypass write with all 64 strobes ends a hold, a partial one waits behind it
    b_lat_min = 4;
    b_lat_max = 8;
    open_write(w, 0, 0, FATE_SLVERR);
    ew = find_entry(w);
    wait_until_b(ew, 200);
    run(2);
    open_write(w, 1, 0, FATE_OK);
    f = find_entry(w);
    run(50);
    expect_answer(w, FWD_HELD, "partial write behind a hold");
    if (ent[f].aw_done) fail("partial write issued behind a hold");
    open_write(w, 1, 1, FATE_OK);
    run(60);
    if (ent[ew].busy) fail("hold not ended by a bypass write of all 64 strobes");
    if (!ent[f].b_done) fail("partial write still waiting after the hold ended");
    drain(2000);

    // Release into an exact record, refused once, then accepted
    open_write(v, 0, 0, FATE_SLVERR);
    ev = find_entry(v);
    open_write(u, 0, 0, FATE_SLVERR);
    eu = find_entry(u);
    wait_until_b(ev, 200);
    wait_until_b(eu, 200);
    run(2);
    r0 = n_rel_refused;
    p_rel_accept = 0;
    i_cmd.release_wr_holds = 1'b1;
    wait_release_idle(100);
    if (n_rel_refused != r0 + 2) fail("two refused release requests expected");
    if (!ent[ev].busy || !ent[eu].busy || !hold_status.held[ev] || !hold_status.held[eu])
      fail("refused release ended a hold");
    expect_answer(v, FWD_HELD, "after a refused release");
    p_rel_accept = 100;
    r0 = n_release;
    i_cmd.release_wr_holds = 1'b1;
    wait_release_idle(100);
    run(4);
    if (n_release != r0 + 2) fail("two accepted releases expected");
    if (ent[ev].busy || ent[eu].busy) fail("released holds not freed");
    expect_answer(v, FWD_NONE, "after the release");
    drain(2000);
    check_memory("holds");
    i_cfg.wr_timeout = '0;
    $display("holds: ended by full writes %0d, releases %0d, refused %0d", n_cover_end, n_release,
             n_rel_refused);
  endtask

  // MISSES WAITING ON A WRITE THAT FAILS BEHIND A FULL LINE
  // A full line that arrives after a miss began to wait must not answer that miss; a timed-out
  // write behind a full line is shown to firmware and freed by the release.
  task automatic expect_from(int m, line_addr_t a, fwd_ans_e exp, string what);
    fwd_ans_e ans;
    query_from(m, a, ans);
    if (ans != exp)
      fail($sformatf(
           "%s: MSHR %0d line %h answered %s, expected %s", what, m, a, ans.name(), exp.name()));
  endtask

  // Bank request of line a granted to MSHR m
  task automatic expect_miss(int m, line_addr_t a, fwd_ans_e exp, string what);
    fwd_ans_e ans;
    request_line(a, ALLOC_MISS, GRANT_FORCE, m, ans);
    if (ans != exp)
      fail($sformatf(
           "%s: MSHR %0d line %h answered %s, expected %s", what, m, a, ans.name(), exp.name()));
  endtask

  // REQUERY AGE
  // A miss waits for a partial write, a younger write of its line enters behind it, and the
  // first write's B OKAY ends the wait: the miss reads DRAM, and the younger write waits for
  // that read. Full (k = 0) and partial (k = 1) younger writes.
  task automatic test_requery_age();
    line_addr_t a;
    int         e1;
    int         e2;
    int         m;
    int         young0;

    $display("re-query age: a waiting miss ignores the writes of its line younger than it");
    knobs_directed();
    rd_live_forced = 1;
    rd_live_force = '0;
    b_lat_min = 60;
    b_lat_max = 60;
    young0 = n_requery_young;
    run(10);
    for (int k = 0; k < 2; k++) begin
      a = line_addr_t'({24'h0D_0001, 8'(8'h40 + k), 2'(k + 1)});
      open_write(a, 1, 0, FATE_OK);
      e1 = find_entry(a);
      expect_request(a, GRANT_FORCE, FWD_WAIT, "miss behind a partial write", m);
      rd_live_force[m] = 1'b1;
      run(2);
      forced_open_rd_dep = m;
      open_write(a, k == 1, 0, FATE_OK);
      e2 = find_entry(a);
      step();
      if (!ent[e2].rd_block) fail("younger write not held behind the miss's read");
      wait_until_b(e1, 400);
      run(2);
      expect_from(m, a, FWD_NONE, "waiting miss after its write's B, younger write behind it");
      run(100);
      if (ent[e2].aw_done) fail("younger write issued while the miss's read lasts");
      rd_live_force[m] = 1'b0;
      wait_until_aw(e2, 50);
      wait_until_b(e2, 400);
    end
    if (n_requery_young < young0 + 2) fail("re-queries did not meet younger writes");
    drain(2000);
    check_memory("re-query age");
  endtask

  // READ BLOCK
  // A write opened behind a live read waits until the read's flag is seen low, for one cycle
  // at least (the MSHR's next use). A write whose MSHR's read has ended goes at once.
  task automatic test_read_block();
    line_addr_t a;
    int         e;

    $display("read block: writes held behind older reads of their line");
    knobs_directed();
    rd_live_forced = 1;
    rd_live_force = '0;
    b_lat_min = 20;
    b_lat_max = 20;
    run(10);
    for (int k = 0; k < 4; k++) begin
      a = line_addr_t'({24'h0E_0001, 8'(8'h50 + k), 2'(k)});
      rd_live_force[3 + k] = (k != 1);
      run(2);
      forced_open_rd_dep = 3 + k;
      open_write(a, k == 2, 0, FATE_OK);
      e = find_entry(a);
      if (k == 1) begin
        // The read had ended before the open
        wait_until_aw(e, 50);
      end else begin
        run(150);
        if (ent[e].aw_done) fail($sformatf("case %0d: write issued while the read lasts", k));
        rd_live_force[3 + k] = 1'b0;
        // Case 3: the MSHR is granted again a cycle later, which does not hold the write
        if (k == 3) begin
          step();
          rd_live_force[3 + k] = 1'b1;
        end
        wait_until_aw(e, 50);
        rd_live_force[3 + k] = 1'b0;
      end
      wait_until_b(e, 200);
    end
    drain(2000);
    check_memory("read block");
    if (n_rd_block < 3 || n_rd_block_end < 3) fail("writes behind reads not exercised");
  endtask

  // Case 0: misses waiting on a failed write; case 1: a timed-out victim behind a full victim
  task automatic test_hold_waits(int which);
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    int         e1;
    int         e2;

    $display("hold waits: writes that fail after a full line of their line arrived, case %0d",
             which);
    knobs_directed();
    i_cfg.wr_timeout = 16'd64;
    x = line_addr_t'({24'h0C_0001, 8'h10, 2'd0});
    y = line_addr_t'({24'h0C_0002, 8'h20, 2'd1});
    z = line_addr_t'({24'h0C_0003, 8'h30, 2'd2});
    run(10);

    if (which == 0) begin
      // Error response: a partial write, a miss waiting on it, then a full line of the line
      b_lat_min = 80;
      b_lat_max = 80;
      open_write(x, 1, 0, FATE_SLVERR);
      e1 = find_entry(x);
      run(6);
      if (!ent[e1].aw_done) fail("partial write of line x not issued");
      expect_miss(5, x, FWD_WAIT, "miss behind a partial write");
      b_lat_min = 30;
      b_lat_max = 30;
      open_write(x, 0, 0, FATE_OK);
      e2 = find_entry(x);
      expect_from(5, x, FWD_WAIT, "waiting miss after a full line arrived");
      expect_answer(x, FWD_DATA, "new miss after the full line");
      wait_until_b(e1, 200);
      if (hold_status.held[e1]) fail("hold started behind a younger full write");
      run(2);
      expect_from(5, x, FWD_HELD, "waiting miss after the error response");
      expect_miss(5, x, FWD_DATA, "same MSHR's next miss");
      drain(2000);

      // Timeout: the same with a dropped B, then the release frees the orphan
      b_lat_min = 30;
      b_lat_max = 30;
      open_write(y, 1, 0, FATE_RELEASE);
      e1 = find_entry(y);
      run(6);
      expect_miss(7, y, FWD_WAIT, "miss behind a partial write without B");
      open_write(y, 0, 0, FATE_OK);
      e2 = find_entry(y);
      wait_until_timeout(e1, 200);
      run(2);
      if (hold_status.held[e1]) fail("hold started behind a younger full write");
      expect_from(7, y, FWD_HELD, "waiting miss after the timeout");
      if (hold_status.orphans != 1) fail("timed-out write not shown as orphaned");
      run(100);
      if (ent[e2].aw_done) fail("full write issued while the old write's ID is orphaned");
      i_cmd.release_wr_holds = 1'b1;
      step();
      run(20);
      if (ent[e1].busy) fail("timed-out write behind a full line not freed by the release");
      if (hold_status.orphans != 0) fail("orphan still shown after the release");
      if (!ent[e2].aw_done) fail("full write did not go out after the release");
      wait_until_b(e2, 200);
    end else begin
      // Victims: the first one's B is lost, a second full victim arrives, then the timeout
      open_write(z, 0, 0, FATE_RELEASE);
      e1 = find_entry(z);
      wait_until_aw(e1, 50);
      open_write(z, 0, 0, FATE_OK);
      e2 = find_entry(z);
      wait_until_timeout(e1, 200);
      run(2);
      if (hold_status.held != '0) fail("hold shown for a covered timeout");
      if (hold_status.orphans != 1) fail("covered timed-out victim not shown as orphaned");
      i_cmd.release_wr_holds = 1'b1;
      step();
      run(20);
      if (ent[e1].busy) fail("covered timed-out victim not freed by the release");
      if (!ent[e2].aw_done) fail("second victim did not go out after the release");
      wait_until_b(e2, 200);
    end
    drain(2000);
    check_memory("hold waits");
    i_cfg.wr_timeout = '0;
  endtask

  // One partition's failing writes hold only its own entries
  task automatic test_hold_parts();
    int c_base;
    int c_err;
    int held1;
    int w;

    $display("holds: failing writes of partition 1 against partition 2");
    knobs_default();
    p_open = 60;
    p_read = 0;
    p_slverr = 0;
    p_release = 0;
    p_awready = 100;
    p_wready = 100;
    b_lat_min = 2;
    b_lat_max = 10;
    open_parts = 8'b0000_0110;
    for (int e = 0; e < NUM_WB; e++) entry_part[e] = (e < 8) ? 1 : 2;
    part_lines = 1;
    w = 3000;
    run(500);
    for (int p = 0; p < NUM_PARTS; p++) aw_count[p] = 0;
    run(w);
    c_base = aw_count[2];

    slverr_parts = 8'b0000_0010;
    run(500);
    for (int p = 0; p < NUM_PARTS; p++) begin
      aw_count[p] = 0;
      n_held_ans_part[p] = 0;
    end
    held1 = 0;
    for (int i = 0; i < w; i++) begin
      step();
      if ($countones(hold_status.held[7:0]) > held1) held1 = $countones(hold_status.held[7:0]);
    end
    c_err = aw_count[2];
    $display("holds: partition 2 wrote %0d lines, %0d without errors; partition 1 held %0d entries",
             c_err, c_base, held1);
    if (held1 < 6) fail("partition 1's failures did not hold its entries");
    if (hold_status.held[15:8] != '0) fail("a hold in partition 2's entries");
    if (n_held_ans_part[2] != 0) fail("a line of partition 2 answered HELD");
    if (n_held_ans_part[1] == 0) fail("no line of partition 1 answered HELD");
    if (c_err * 10 < c_base * 9) fail("partition 2 slowed by partition 1's holds");
    slverr_parts = '0;
    drain(4000);
    check_memory("hold partitions");
  endtask

  // FORWARDING RACES
  // Each query meets one event of its line in its own cycle (or in its B4 cycle). The literal
  // answers below are the specification's; the model checks every answer on its own as well.
  function automatic line_addr_t race_line(int k, int bank);
    return line_addr_t'({24'h0F_0000 + 24'(k), 8'(k), 2'(bank)});
  endfunction

  function automatic int find_free_entries();
    int n;
    n = 0;
    for (int e = 0; e < NUM_WB; e++) if (!ent[e].busy) n++;
    return n;
  endfunction

  // Open a write of line a in the next cycle, without waiting
  task automatic arm_open(line_addr_t a, bit partial, fate_e fate);
    traffic_on            = 1;
    withhold_valid        = 1;
    withhold_line         = a;
    withhold_fate         = fate;
    forced_open_valid     = 1;
    forced_open_line      = a;
    forced_open_partial   = partial;
    forced_open_full_strb = 0;
  endtask

  task automatic wait_w(int e, int limit);
    wait_entry(e, EV_W, limit, "not sent");
  endtask

  // The B of entry e comes in the next cycle
  task automatic fire_b(int e);
    int i;
    i = b_index(e);
    if (i < 0) begin
      fail($sformatf("no B due for entry %0d", e));
    end else begin
      b_q[i].withheld    = 0;
      b_q[i].ready_cycle = 0;
    end
  endtask

  task automatic wait_forward(int m, int limit);
    int n;
    n = 0;
    while (m >= 0 && fwd_exp[m] && n < limit) begin
      step();
      n++;
    end
    if (m < 0 || fwd_exp[m] || mshr_st[m] != MS_IDLE)
      fail($sformatf("forward to MSHR %0d not delivered", m));
  endtask

  task automatic expect_request(line_addr_t a, grant_e grant, fwd_ans_e exp, string what,
                                output int m);
    fwd_ans_e got;
    request_line(a, ALLOC_MISS, grant, -1, got);
    m = bank_mshr[int'(a[1:0])];
    if (got != exp)
      fail($sformatf("%s: line %h answered %s, expected %s", what, a, got.name(), exp.name()));
    if (grant == GRANT_FORCE && m < 0) fail($sformatf("%s: request not granted", what));
  endtask

  // Request of line a now and the B of entry e in its answer cycle; returns the answer
  task automatic request_with_b4_event(line_addr_t a, grant_e grant, int e, output fwd_ans_e got,
                                       output int m);
    int b;
    int seq0;
    b                     = int'(a[1:0]);
    seq0                  = bank_seq[b];
    forced_alloc_valid[b] = 1;
    forced_alloc_kind[b]  = ALLOC_MISS;
    forced_alloc_line[b]  = a;
    forced_alloc_grant[b] = grant;
    forced_alloc_mshr[b]  = -1;
    step();
    fire_b(e);
    while (bank_seq[b] == seq0) step();
    got = bank_result[b];
    m   = bank_mshr[b];
  endtask

  // Let every write of the cases finish: due B now, holds released
  task automatic settle();
    int n;
    n = 0;
    while (n < 1000) begin
      bit busy;
      for (int i = 0; i < b_q.size(); i++) begin
        if (!b_q[i].withheld) b_q[i].ready_cycle = 0;
      end
      busy = 0;
      for (int e = 0; e < NUM_WB; e++) if (ent[e].busy) busy = 1;
      if (!busy && !rel_pend) break;
      if (n % 50 == 49 && any_held() && release_safe() && !hold_status.busy)
        i_cmd.release_wr_holds = 1'b1;
      step();
      n++;
    end
    for (int e = 0; e < NUM_WB; e++) begin
      if (ent[e].busy)
        fail($sformatf(
             "entry %0d left busy (line %h staged %0b aw %0b w %0b b %0b hold %0b fwd %0d)",
             e,
             ent[e].addr,
             ent[e].staged,
             ent[e].aw_done,
             ent[e].w_done,
             ent[e].b_done,
             ent[e].hold,
             ent[e].fwd_waiting
             ));
    end
    run(4);
  endtask

  task automatic test_races();
    line_addr_t a;
    int         e;
    int         f;
    int         o;
    int         m;
    int         m2;
    int         t0;
    fwd_ans_e   got;

    $display("races: forwarding queries meeting an event of their line in their own cycle");
    knobs_directed();
    // A B comes only when a case fires it
    b_lat_min = 1_000_000;
    b_lat_max = 1_000_000;
    run(10);

    // Opens
    a = race_line(1, 0);
    arm_open(a, 0, FATE_OK);
    expect_request(a, GRANT_FORCE, FWD_DATA, "full line opening in the query cycle", m);
    wait_forward(m, 100);
    a = race_line(2, 1);
    arm_open(a, 1, FATE_OK);
    expect_request(a, GRANT_FORCE, FWD_WAIT, "partial write opening in the query cycle", m);
    e = find_entry(a);
    wait_w(e, 50);
    fire_b(e);
    run(4);
    expect_from(m, a, FWD_NONE, "waiting miss after its write's B");
    a = race_line(3, 2);
    arm_open(a, 0, FATE_OK);
    step();
    expect_request(a, GRANT_FORCE, FWD_DATA, "full line opened the cycle before", m);
    wait_forward(m, 100);
    settle();

    // B OKAY in the query cycle
    a = race_line(4, 3);
    open_write(a, 1, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    expect_request(a, GRANT_REFUSE, FWD_WAIT, "partial write in flight", m2);
    fire_b(e);
    expect_request(a, GRANT_FORCE, FWD_NONE, "partial write's B OKAY in the query cycle", m);
    a = race_line(5, 0);
    open_write(a, 0, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    fire_b(e);
    expect_request(a, GRANT_FORCE, FWD_NONE, "full line's B OKAY in the query cycle", m);
    a = race_line(6, 1);
    open_write(a, 1, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    expect_request(a, GRANT_FORCE, FWD_WAIT, "partial write in flight", m);
    fire_b(e);
    expect_from(m, a, FWD_NONE, "awaited write's B OKAY in the re-query cycle");
    settle();

    // Error responses in the query cycle
    a = race_line(7, 2);
    open_write(a, 1, 0, FATE_SLVERR);
    e = find_entry(a);
    wait_w(e, 50);
    fire_b(e);
    expect_request(a, GRANT_FORCE, FWD_HELD, "partial write's error response in the query cycle",
                   m);
    expect_request(a, GRANT_REFUSE, FWD_HELD, "held line", m2);
    a = race_line(8, 3);
    open_write(a, 0, 0, FATE_SLVERR);
    e = find_entry(a);
    wait_w(e, 50);
    fire_b(e);
    expect_request(a, GRANT_FORCE, FWD_DATA, "full line failing in the query cycle", m);
    wait_forward(m, 100);
    run(2);
    if (!ent[e].busy || !ent[e].hold) fail("failed full line not held after its forward");
    expect_request(a, GRANT_REFUSE, FWD_HELD, "held full line", m2);
    a = race_line(9, 0);
    open_write(a, 1, 0, FATE_SLVERR);
    e = find_entry(a);
    wait_w(e, 50);
    expect_request(a, GRANT_FORCE, FWD_WAIT, "partial write in flight", m);
    fire_b(e);
    expect_from(m, a, FWD_HELD, "awaited write's error response in the re-query cycle");
    settle();

    // An older write fails in the query cycle behind a full line: no hold starts, yet the miss
    // that would wait behind it fails
    a = race_line(10, 1);
    open_write(a, 1, 0, FATE_SLVERR);
    o = find_entry(a);
    wait_w(o, 50);
    open_write(a, 0, 0, FATE_OK);
    f = find_entry(a);
    open_write(a, 1, 0, FATE_OK);
    e = find_entry(a);
    run(4);
    expect_request(a, GRANT_REFUSE, FWD_WAIT, "partial write behind a full line", m2);
    fire_b(o);
    expect_request(a, GRANT_FORCE, FWD_HELD, "older write failing in the query cycle", m);
    run(2);
    if (hold_status.held[o]) fail("hold started behind a full line");
    expect_request(a, GRANT_REFUSE, FWD_WAIT, "next query after the failure", m2);
    // A partial write opening in the cycle an older write of its line fails
    a = race_line(11, 2);
    open_write(a, 1, 0, FATE_SLVERR);
    o = find_entry(a);
    wait_w(o, 50);
    arm_open(a, 1, FATE_OK);
    fire_b(o);
    expect_request(a, GRANT_FORCE, FWD_HELD, "partial open while an older write fails", m);
    settle();

    // Events in the answer cycle (B4). A refused DATA pins its entry through that cycle, a
    // granted one forwards whatever the B, and a WAIT record takes the event in.
    a = race_line(12, 3);
    open_write(a, 0, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    request_with_b4_event(a, GRANT_REFUSE, e, got, m);
    if (got != FWD_DATA) fail($sformatf("refused full line answered %s", got.name()));
    run(10);
    if (ent[e].busy) fail("refused DATA kept its entry");
    a = race_line(13, 0);
    open_write(a, 0, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    request_with_b4_event(a, GRANT_FORCE, e, got, m);
    if (got != FWD_DATA) fail($sformatf("granted full line answered %s", got.name()));
    wait_forward(m, 100);
    a = race_line(14, 1);
    open_write(a, 1, 0, FATE_OK);
    e = find_entry(a);
    wait_w(e, 50);
    request_with_b4_event(a, GRANT_FORCE, e, got, m);
    if (got != FWD_WAIT) fail($sformatf("partial write answered %s", got.name()));
    run(3);
    expect_from(m, a, FWD_NONE, "waiting miss whose write had B OKAY in the answer cycle");
    a = race_line(15, 2);
    open_write(a, 1, 0, FATE_SLVERR);
    e = find_entry(a);
    wait_w(e, 50);
    request_with_b4_event(a, GRANT_FORCE, e, got, m);
    if (got != FWD_WAIT) fail($sformatf("partial write answered %s", got.name()));
    run(3);
    expect_from(m, a, FWD_HELD, "waiting miss whose write failed in the answer cycle");
    // An older write fails in the answer cycle behind a full line: no hold starts, the record
    // fails the waiting miss
    a = race_line(16, 3);
    open_write(a, 1, 0, FATE_SLVERR);
    o = find_entry(a);
    wait_w(o, 50);
    open_write(a, 0, 0, FATE_OK);
    open_write(a, 1, 0, FATE_OK);
    run(4);
    request_with_b4_event(a, GRANT_FORCE, o, got, m);
    if (got != FWD_WAIT)
      fail($sformatf("partial write behind a full line answered %s", got.name()));
    run(3);
    if (hold_status.held[o]) fail("hold started behind a full line");
    expect_from(m, a, FWD_HELD, "waiting miss whose older write failed in the answer cycle");
    settle();

    // Timeouts: queries at offsets around the deadline, bank requests and re-queries. A knob set
    // in cycle c reaches the DUT in cycle c + 2.
    i_cfg.wr_timeout = 16'd40;
    t0 = n_race_timeout;
    for (int d = -1; d <= 4; d++) begin
      for (int k = 0; k < 2; k++) begin
        a = race_line(20 + 2 * (d + 1) + k, (d + 2 + k) % NUM_BANKS);
        open_write(a, 1, 0, FATE_RELEASE);
        e = find_entry(a);
        wait_until_aw(e, 50);
        m = -1;
        if (k == 1) expect_request(a, GRANT_FORCE, FWD_WAIT, "partial write without B", m);
        while (longint'(cycle) + 2 < ent[e].aw_cycle + longint'(i_cfg.wr_timeout) + longint'(d))
        step();
        if (k == 0) request_line(a, ALLOC_MISS, GRANT_REFUSE, -1, got);
        else query_from(m, a, got);
        run(60);
        if (k == 1 && mshr_st[m] == MS_WAIT) expect_from(m, a, FWD_HELD, "after the timeout");
        release_all();
      end
    end
    $display("races: %0d queries met a timeout in their cycle", n_race_timeout - t0);
    if (n_race_timeout < t0 + 2) fail("a bank request and a re-query must each meet a timeout");
    i_cfg.wr_timeout = '0;
    settle();

    // A hold released in the query cycle still answers HELD; the next query reads DRAM
    a = race_line(40, 3);
    open_write(a, 0, 0, FATE_SLVERR);
    e = find_entry(a);
    wait_w(e, 50);
    fire_b(e);
    run(4);
    t0 = n_race_release;
    begin
      int seq0;
      seq0 = bank_seq[3];
      query_on_release = 1;
      i_cmd.release_wr_holds = 1'b1;
      wait_release_idle(100);
      run(2);
      if (bank_seq[3] == seq0 || bank_result[3] != FWD_HELD)
        fail("query in the release cycle not answered HELD");
    end
    if (n_race_release == t0) fail("no query met the release of its line");
    expect_request(a, GRANT_REFUSE, FWD_NONE, "line after its release", m2);
    settle();

    // Forwarded lines while read beats wait: each one holds RREADY low for its cycle
    t0 = n_fwd_rblock;
    p_read = 90;
    p_rvalid = 100;
    r_lat_min = 1;
    r_lat_max = 4;
    b_lat_min = 2;
    b_lat_max = 6;
    for (int k = 0; k < 24; k++) begin
      a = race_line(50 + k, k % NUM_BANKS);
      while (find_free_entries() < 2) step();
      arm_open(a, 0, FATE_OK);
      expect_request(a, GRANT_FORCE, FWD_DATA, "full line opening with reads in flight", m);
    end
    drain(4000);
    $display("races: %0d forwarded lines met a waiting read beat", n_fwd_rblock - t0);
    if (n_fwd_rblock == t0) fail("no forwarded line met a waiting read beat");
    check_memory("races");
    $display(
        "races: open before %0d, B OKAY %0d, error %0d, timeout %0d, release %0d, refused %0d",
        n_race_open_prev, n_race_ok, n_race_fail, n_race_timeout, n_race_release, n_data_refused);
  endtask

  task automatic test_main();
    // Random traffic, a reset in mid-traffic, then more traffic
    $display("random: opens, partial writes, queries, reads, errors");
    knobs_default();
    run(8000);
    do_reset(3);
    // First cycle after reset: traffic is offered at once
    run(8000);
    drain(5000);
    check_memory("random");

    test_timeout();
    test_regulator();

    // Heavy same-line traffic with a small footprint and slow B
    $display("random: slow B, many same-line writes");
    knobs_default();
    b_lat_min = 20;
    b_lat_max = 60;
    p_open = 60;
    run(6000);
    drain(8000);
    check_memory("same-line");

    // Every scenario the checks depend on must have happened
    $display("coverage: answers none %0d data %0d wait %0d held %0d, forwards %0d",
             n_ans[FWD_NONE], n_ans[FWD_DATA], n_ans[FWD_WAIT], n_ans[FWD_HELD], n_fwd);
    $display("coverage: same-line opens %0d, open and query in one cycle %0d, SLVERR %0d",
             n_same_line_open, n_open_query_same_cycle, n_slverr);
    $display("coverage: partial %0d, W before AW %0d, reopen after free %0d", n_partial,
             n_w_before_aw, n_reopen_next);
    $display("coverage: records response %0d timeout %0d, poisoned beats %0d %0d", n_rec_resp,
             n_rec_timeout, n_poison_beat[0], n_poison_beat[1]);
    $display("coverage: holds ended by full writes %0d, release requests %0d, releases %0d",
             n_cover_end, n_rel_req, n_release);
    $display(
        "coverage: races open before %0d, B OKAY %0d, error %0d, timeout %0d, DATA line failing %0d",
        n_race_open_prev, n_race_ok, n_race_fail, n_race_timeout, n_race_data_fail);
    $display("coverage: races release %0d, cover %0d; DATA refused %0d, granted WAIT %0d",
             n_race_release, n_race_cover, n_data_refused, n_b4_wait);
    $display("coverage: re-queries %0d, forwards expected %0d, forwards with a read beat held %0d",
             n_requery, n_fwd_expected, n_fwd_rblock);
    $display("coverage: re-queries meeting younger writes %0d, writes behind reads %0d ended %0d",
             n_requery_young, n_rd_block, n_rd_block_end);
    if (n_rec_resp != n_slverr || n_rec_timeout != timeouts_seen)
      fail("records do not match the error responses and timeouts");
    if (n_ans[FWD_DATA] < 100 || n_ans[FWD_WAIT] < 100 || n_ans[FWD_HELD] < 2 ||
        n_ans[FWD_NONE] < 100 || n_fwd < 100 || n_same_line_open < 100 ||
        n_open_query_same_cycle < 20 || n_slverr < 10 || n_partial < 100 || n_reopen_next < 50 ||
        n_cover_end < 10 || n_release < 5)
      fail("a scenario was not exercised");
    if (n_race_open_prev < 100 || n_race_ok < 100 || n_race_fail < 2 || n_race_data_fail < 1 ||
        n_race_release < 1 || n_race_cover < 1 || n_data_refused < 100 || n_b4_wait < 100 ||
        n_requery < 1000 || n_fwd_rblock < 100)
      fail("a forwarding race was not exercised");
    if (n_requery_young < 100 || n_rd_block < 100 || n_rd_block_end < 100)
      fail("a read and write order case was not exercised");
  endtask

  // MAIN
  int unsigned seed;
  string test_name;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
    if (rng_state == 0) rng_state = 1;
    $display("tb_gyb_wbuf seed %0d", seed);

    cfg_default();
    i_cmd = '0;
    wb_open_valid = '0;
    wb_open = '0;
    stage_valid = '0;
    stage = '0;
    alloc_valid = '0;
    alloc = '0;
    ans_valid = '0;
    ans = '0;
    fwdq_valid = 1'b0;
    fwdq = '0;
    draining = 0;
    for (int b = 0; b < NUM_BANKS; b++) bank_seq[b] = 0;
    rd_valid = '0;
    rd = '0;
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_arready = 1'b0;
    m_bvalid = 1'b0;
    m_bid = '0;
    m_bresp = '0;
    m_rvalid = 1'b0;
    m_rid = '0;
    m_rdata = '0;
    m_rresp = '0;
    m_rlast = 1'b0;
    m_ruser = 1'b0;
    rd_live = '0;
    rd_live_prev = '0;
    wb_dep_valid = '0;
    wb_dep = '0;
    for (int b = 0; b < NUM_BANKS; b++) late_dep[b] = -1;
    hold_rel_ans = '0;
    timeouts_seen = 0;
    for (int e = 0; e < NUM_WB; e++) begin
      ent[e].fate = FATE_OK;
      ent[e].addr = '0;
      ent[e].seq = -1;
      ent[e].free_cycle = -10;
      ent[e].open_cycle = -10;
      ent[e].ok_cycle = -1;
      ent[e].fail_cycle = -1;
      ent[e].pin_cycle = -1;
    end
    in_reset = 0;
    knobs_default();
    traffic_on = 0;
    queries_on = 0;
    model_reset();
    do_reset(5);

    if (!$value$plusargs("test=%s", test_name)) test_name = "wbuf_main";
    case (test_name)
      "wbuf_main": test_main();
      "wbuf_err_events": test_err_events();
      "wbuf_holds": test_holds();
      "wbuf_hold_parts": test_hold_parts();
      "wbuf_hold_waits": test_hold_waits(0);
      "wbuf_hold_orphans": test_hold_waits(1);
      "wbuf_races": test_races();
      "wbuf_requery_age": test_requery_age();
      "wbuf_read_block": test_read_block();
      "wbuf_guarantee": test_guarantee();
      "wbuf_limit_guarantee": test_limit_guarantee();
      "wbuf_limit_depth": test_limit_depth();
      "wbuf_limit_stale": test_limit_stale();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("PASS: tb_gyb_wbuf %s (%0d cycles)", test_name, cycle);
      $finish(0);
    end else begin
      $fatal(1, "FAIL: tb_gyb_wbuf %s with %0d errors", test_name, errors);
    end
  end

endmodule
