// MSHR line uniqueness and fill issue at a reduced entry count, against free surroundings.
module gyb_fv_mshr
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                         i_clk,
    // FREE INPUTS
    input cfg_t                         i_cfg,
    input cfg_cmd_t                     i_cmd,
    input logic        [NUM_BANKS-1:0]  i_alloc_valid,
    input alloc_req_t  [NUM_BANKS-1:0]  i_alloc,
    input logic        [   NUM_WB-1:0]  i_wb_free,
    input logic        [NUM_BANKS-1:0]  i_mshr_free_valid,
    input mshr_idx_t   [NUM_BANKS-1:0]  i_mshr_free_idx,
    input logic        [NUM_BANKS-1:0]  i_fill_slot,
    input logic        [NUM_PORTS-1:0]  i_port_offer,
    input logic        [NUM_PORTS-1:0]  i_port_grant,
    input fwd_ans_e    [NUM_BANKS-1:0]  i_fwd_ans,
    input fwd_ans_e                     i_fwdq_ans,
    input logic                         i_fwd_valid,
    input fwd_line_t                    i_fwd,
    input logic                         i_wb_done,
    input lost_tab_t   [NUM_BANKS-1:0]  i_lost,
    input logic        [NUM_BANKS-1:0]  i_lost_new,
    input logic        [NUM_PARTS-1:0]  i_rd_ready,
    input logic                         i_rbeat_valid,
    input dram_rbeat_t                  i_rbeat
);

  // Entry states of the unit, as gyb_mshr numbers them
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_FWD = 4'd6;
  localparam logic [3:0] ST_CAND = 4'd11;
  localparam logic [3:0] ST_FILL = 4'd12;

  // RESET
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // DEVICE
  logic          [NUM_BANKS-1:0] ans_valid;
  alloc_ans_t    [NUM_BANKS-1:0] ans;
  logic          [NUM_BANKS-1:0] wb_open_valid;
  wb_open_t      [NUM_BANKS-1:0] wb_open;
  logic          [NUM_BANKS-1:0] fill_valid;
  fill_op_t                      fill;
  logic          [NUM_PORTS-1:0] fill_ports;
  line_t                         fill_line;
  logic                          fwdq_valid;
  fwd_query_t                    fwdq;
  logic          [NUM_PARTS-1:0] rd_valid;
  dram_rd_t      [NUM_PARTS-1:0] rd;
  logic                          free_evt;
  logic          [ NUM_MSHR-1:0] busy;
  logic          [ NUM_MSHR-1:0] unusable;
  logic                          rd_timeout_evt;
  logic                          rd_error_evt;
  dram_err_evt_t                 err;
  logic          [NUM_BANKS-1:0] alloc_valid;

  // A bank asks only for lines of its own
  assign alloc_valid = i_alloc_valid & {NUM_BANKS{rst_n}};

  gyb_mshr #(
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cfg            (i_cfg),
      .i_cmd            (i_cmd),
      .i_alloc_valid    (alloc_valid),
      .i_alloc          (i_alloc),
      .o_ans_valid      (ans_valid),
      .o_ans            (ans),
      .o_wb_open_valid  (wb_open_valid),
      .o_wb_open        (wb_open),
      .i_wb_free        (i_wb_free),
      .i_mshr_free_valid(i_mshr_free_valid),
      .i_mshr_free_idx  (i_mshr_free_idx),
      .i_fill_slot      (i_fill_slot),
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_fill_ports     (fill_ports),
      .o_fill_line      (fill_line),
      .i_port_offer     (i_port_offer),
      .i_port_grant     (i_port_grant),
      .i_fwd_ans        (i_fwd_ans),
      .o_fwdq_valid     (fwdq_valid),
      .o_fwdq           (fwdq),
      .i_fwdq_ans       (i_fwdq_ans),
      .i_fwd_valid      (i_fwd_valid),
      .i_fwd            (i_fwd),
      .i_wb_done        (i_wb_done),
      .i_lost           (i_lost),
      .i_lost_new       (i_lost_new),
      .o_rd_valid       (rd_valid),
      .o_rd             (rd),
      .i_rd_ready       (i_rd_ready),
      .i_rbeat_valid    (i_rbeat_valid),
      .i_rbeat          (i_rbeat),
      .o_free_evt       (free_evt),
      .o_busy           (busy),
      .o_unusable       (unusable),
      .o_rd_timeout_evt (rd_timeout_evt),
      .o_rd_error_evt   (rd_error_evt),
      .o_err            (err)
  );

  // ENVIRONMENT
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (!i_alloc_valid[b] || line_bank(i_alloc[b].addr) == bank_t'(b));
    end
  end

  // PROPERTIES
  // At most one busy MSHR per line address: timeouts, late responses, forwarding answers and
  // re-queries, the release in the fill's B2 and a grant in that cycle all run against free
  // inputs. A fill is issued only into a slot announced in the cycle before, one at a time, and
  // the buffer line read for it in its B2 belongs to its MSHR and generation.
  logic                 line_dup;
  logic [NUM_BANKS-1:0] slot_r;
  logic                 read_own;
  logic                 stages_own;
  logic                 stages_distinct;
  logic                 cand_own;
  logic                 freeing_own;
  logic                 busy_state;

  always_ff @(posedge i_clk) slot_r <= i_fill_slot;

  always_comb begin
    line_dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (busy[i] && busy[j] && u_dut.addr_now[i] == u_dut.addr_now[j]) line_dup = 1'b1;
      end
    end
    read_own = !u_dut.stage_valid[3]
               || (u_dut.state_r[u_dut.stage_ref[3].idx] == ST_FILL
                   && u_dut.gen_r[u_dut.stage_ref[3].idx] == u_dut.stage_ref[3].gen);
  end

  // Invariants that let the induction start only from states the unit can reach: every fill
  // in flight up to its B2 and every bank's fill candidate names its own MSHR, once each, and
  // the busy flags match the entry states
  always_comb begin
    logic      [3:0] live;
    mshr_ref_t [3:0] refs;
    live            = {u_dut.stage_valid[3:1], fill_valid != '0};
    refs            = {u_dut.stage_ref[3], u_dut.stage_ref[2], u_dut.stage_ref[1], fill.mref};
    stages_own      = 1'b1;
    stages_distinct = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if (live[k] && !(u_dut.state_r[refs[k].idx] == ST_FILL
                       && u_dut.gen_r[refs[k].idx] == refs[k].gen))
        stages_own = 1'b0;
      for (int j = k + 1; j < 4; j++) begin
        if (live[k] && live[j] && refs[k].idx == refs[j].idx) stages_distinct = 1'b0;
      end
    end
    cand_own = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_dut.u_fill.cand_valid_r[b]
          && !(u_dut.state_r[u_dut.u_fill.cand_idx_r[b]] == ST_CAND
               && u_dut.entry_bank[u_dut.u_fill.cand_idx_r[b]] == bank_t'(b)))
        cand_own = 1'b0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (u_dut.state_r[i] == ST_CAND
          && !(u_dut.u_fill.cand_valid_r[u_dut.entry_bank[i]]
               && u_dut.u_fill.cand_idx_r[u_dut.entry_bank[i]] == mshr_idx_t'(i)))
        cand_own = 1'b0;
    end
    busy_state = 1'b1;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (u_dut.busy_r[i] != ((i < ENTRIES) && (u_dut.state_r[i] != ST_IDLE))) busy_state = 1'b0;
    end
    freeing_own = 1'b1;
    for (int i = 0; i < NUM_MSHR; i++) begin
      if (u_dut.freeing_r[i] && !(live[3] && u_dut.stage_ref[3].idx == mshr_idx_t'(i)))
        freeing_own = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      p_line_unique : assert (!line_dup);
      p_one_fill : assert ((fill_valid & (fill_valid - 1'b1)) == '0);
      p_read_own : assert (read_own);
      p_stages_own : assert (stages_own);
      p_stages_distinct : assert (stages_distinct);
      p_cand_own : assert (cand_own);
      p_freeing_own : assert (freeing_own);
      p_busy_state : assert (busy_state);
    end
    if (rst_n && !init_r) begin
      p_fill_announced : assert ((fill_valid & ~slot_r) == '0);
    end
  end

  // NON-VACUITY
  // Two live lines at once, an entry granted again in its release cycle, a timeout, a fill
  // issued, a re-query and a forwarded line
  logic reuse;

  always_comb begin
    reuse = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_dut.alloc_we[b] && u_dut.freeing_r[u_dut.grant_mshr[b]]) reuse = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_two_lines : cover ((busy & (busy - 1'b1)) != '0);
      c_reuse : cover (reuse);
      c_timeout : cover (u_dut.timeout_valid);
      c_fill : cover (fill_valid != '0);
      c_requery : cover (fwdq_valid);
      c_forward : cover (i_fwd_valid && u_dut.state_r[i_fwd.idx] == ST_FWD);
    end
  end

endmodule
