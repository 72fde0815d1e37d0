// Writeback buffer, downstream regulator and AXI4 master of the cache.
module gyb_wbuf
  import gyb_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input cfg_t     i_cfg,
    input cfg_cmd_t i_cmd,

    // ENTRY OPEN AND RELEASE
    input  logic       [NUM_BANKS-1:0] i_wb_open_valid,
    input  wb_open_t   [NUM_BANKS-1:0] i_wb_open,
    input  logic       [NUM_BANKS-1:0] i_wb_dep_valid,
    input  wb_rd_dep_t [NUM_BANKS-1:0] i_wb_dep,
    output logic       [   NUM_WB-1:0] o_wb_free,

    // VICTIM STAGING
    input  logic        [NUM_BANKS-1:0] i_stage_valid,
    input  stage_line_t [NUM_BANKS-1:0] i_stage,
    output logic        [NUM_BANKS-1:0] o_stage_ready,

    // FORWARDING
    input  logic       [NUM_BANKS-1:0] i_alloc_valid,
    input  alloc_req_t [NUM_BANKS-1:0] i_alloc,
    input  logic       [NUM_BANKS-1:0] i_ans_valid,
    input  alloc_ans_t [NUM_BANKS-1:0] i_ans,
    output fwd_ans_e   [NUM_BANKS-1:0] o_fwd_ans,
    input  logic                       i_fwdq_valid,
    input  fwd_query_t                 i_fwdq,
    output fwd_ans_e                   o_fwdq_ans,
    output logic                       o_fwd_valid,
    output fwd_line_t                  o_fwd,
    output logic                       o_wb_done,
    input  logic       [ NUM_MSHR-1:0] i_rd_live,

    // DOWNSTREAM READS
    input  logic        [NUM_PARTS-1:0] i_rd_valid,
    input  dram_rd_t    [NUM_PARTS-1:0] i_rd,
    output logic        [NUM_PARTS-1:0] o_rd_ready,
    output logic                        o_rbeat_valid,
    output dram_rbeat_t                 o_rbeat,

    // WRITE HOLDS
    output hold_rel_t     o_hold_rel,
    input  hold_rel_ans_t i_hold_rel_ans,
    output hold_status_t  o_hold_status,

    // EVENTS
    output logic o_wr_timeout_evt,
    output logic o_wr_error_evt,
    output dram_err_evt_t o_err,

    // AXI4 MASTER
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [  M_ID_W-1:0] o_m_awid,
    output logic [  ADDR_W-1:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic [  USER_W-1:0] o_m_awuser,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    output logic [M_DATA_W-1:0] o_m_wdata,
    output logic [M_STRB_W-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    output logic                o_m_wuser,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [  M_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [  M_ID_W-1:0] o_m_arid,
    output logic [  ADDR_W-1:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic [  USER_W-1:0] o_m_aruser,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [  M_ID_W-1:0] i_m_rid,
    input  logic [M_DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic                i_m_ruser
);

  // Nothing is accepted from the banks or the MSHR unit while in reset
  logic run;

  assign run = i_rst_n;

  // STAGING DRAIN
  // One line per cycle into the data RAM, round-robin over the banks.
  logic        [NUM_BANKS-1:0] stage_req;
  logic                        stage_any;
  bank_t                       stage_bank;
  bank_t                       stage_ptr_r;
  logic                        stage_we;
  stage_line_t                 stage_line;

  assign stage_req = run ? i_stage_valid : '0;

  gyb_wb_rr_pick #(
      .N(NUM_BANKS)
  ) u_stage_pick (
      .i_req(stage_req),
      .i_ptr(stage_ptr_r),
      .o_any(stage_any),
      .o_idx(stage_bank)
  );

  assign stage_we      = stage_any;
  assign stage_line    = i_stage[stage_bank];
  assign o_stage_ready = stage_any ? (NUM_BANKS'(1) << stage_bank) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stage_ptr_r <= '0;
    else if (stage_any) stage_ptr_r <= stage_bank + bank_t'(1);
  end

  // ENTRY TABLE
  line_addr_t [   NUM_WB-1:0] entry_addr;
  logic       [   NUM_WB-1:0] entry_tail;
  logic       [   NUM_WB-1:0] entry_tail_full;
  logic       [   NUM_WB-1:0] entry_pending;
  logic       [   NUM_WB-1:0] entry_holding;
  logic       [   NUM_WB-1:0] entry_b_ok;
  logic       [   NUM_WB-1:0] entry_fail_now;
  logic       [   NUM_WB-1:0] entry_fail_reach;
  logic       [   NUM_WB-1:0] fwd_busy;
  logic       [   NUM_WB-1:0] fwd_pin;
  logic       [   NUM_WB-1:0] data_valid;
  logic       [   NUM_WB-1:0] entry_poison;
  logic       [NUM_PARTS-1:0] wr_req_nxt;
  logic                       wr_grant;
  logic                       rd_fire;
  part_t                      grant_part;
  dram_rd_t                   aw_req;
  wb_idx_t                    aw_entry;
  logic                       aw_fire;
  wb_idx_t                    aw_fire_entry;
  logic                       w_ram_req;
  logic                       w_ram_wait;
  wb_idx_t                    w_ram_entry;
  logic                       w_ram_gnt;
  logic                       w_taken;
  logic                       w_poison;
  logic       [   NUM_WB-1:0] entry_partial;
  logic                       b_valid;
  logic       [   M_ID_W-1:0] b_id;
  axi_resp_e                  b_resp;

  gyb_wb_entries u_entries (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_cmd           (i_cmd),
      .i_open_valid    (i_wb_open_valid),
      .i_open          (i_wb_open),
      .o_wb_free       (o_wb_free),
      .i_stage_we      (stage_we),
      .i_stage_idx     (stage_line.idx),
      .i_stage_poison  (stage_line.poison),
      .i_stage_full    (stage_line.strb == '1),
      .o_partial       (entry_partial),
      .o_addr          (entry_addr),
      .o_tail          (entry_tail),
      .o_tail_full     (entry_tail_full),
      .o_pending       (entry_pending),
      .o_holding       (entry_holding),
      .o_b_ok          (entry_b_ok),
      .o_fail_now      (entry_fail_now),
      .o_fail_reach    (entry_fail_reach),
      .i_fwd_busy      (fwd_busy | fwd_pin),
      .o_data_valid    (data_valid),
      .o_poison        (entry_poison),
      .o_wr_req_nxt    (wr_req_nxt),
      .i_wr_grant      (wr_grant),
      .i_wr_part       (grant_part),
      .o_aw            (aw_req),
      .o_aw_entry      (aw_entry),
      .i_aw_fire       (aw_fire),
      .i_aw_fire_entry (aw_fire_entry),
      .i_w_read        (w_taken),
      .i_w_read_entry  (w_ram_entry),
      .o_w_poison      (w_poison),
      .i_b_valid       (b_valid),
      .i_b_id          (b_id),
      .i_b_resp        (b_resp),
      .i_rd_live       (i_rd_live),
      .i_dep_valid     (i_wb_dep_valid),
      .i_dep           (i_wb_dep),
      .o_hold_rel      (o_hold_rel),
      .i_hold_rel_ans  (i_hold_rel_ans),
      .o_hold_status   (o_hold_status),
      .o_wb_done       (o_wb_done),
      .o_wr_timeout_evt(o_wr_timeout_evt),
      .o_wr_error_evt  (o_wr_error_evt),
      .o_err           (o_err)
  );

  // FORWARDING ANSWERS
  logic      [NUM_WB-1:0] fwd_new;
  mshr_idx_t [NUM_WB-1:0] fwd_new_mshr;

  gyb_wb_fwd_ans u_fwd_ans (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_addr       (entry_addr),
      .i_tail       (entry_tail),
      .i_tail_full  (entry_tail_full),
      .i_pending    (entry_pending),
      .i_holding    (entry_holding),
      .i_b_ok       (entry_b_ok),
      .i_fail_now   (entry_fail_now),
      .i_fail_reach (entry_fail_reach),
      .i_open_valid (i_wb_open_valid),
      .i_open       (i_wb_open),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .i_ans_valid  (i_ans_valid),
      .i_ans        (i_ans),
      .o_fwd_ans    (o_fwd_ans),
      .i_fwdq_valid (i_fwdq_valid),
      .i_fwdq       (i_fwdq),
      .o_fwdq_ans   (o_fwdq_ans),
      .o_fwd_new    (fwd_new),
      .o_fwd_mshr   (fwd_new_mshr),
      .o_pin        (fwd_pin)
  );

  // REGULATOR
  // Each partition offers its own read, so a partition held by its limit never blocks another
  logic     [NUM_PARTS-1:0] rd_valid;
  logic                     ar_room_nxt;
  logic                     aw_room_nxt;
  dram_rd_t                 ar_req;
  logic                     ar_issue;
  logic                     aw_issue;

  assign rd_valid = run ? i_rd_valid : '0;
  assign ar_req   = i_rd[grant_part];
  assign ar_issue = o_m_arvalid && i_m_arready;
  assign aw_issue = o_m_awvalid && i_m_awready;

  gyb_wb_regulator u_regulator (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_rd_valid     (rd_valid),
      .i_rd_room_nxt  (ar_room_nxt),
      .i_wr_req_nxt   (wr_req_nxt),
      .i_wr_room_nxt  (aw_room_nxt),
      .i_ar_issue     (ar_issue),
      .i_ar_issue_part(o_m_aruser),
      .i_aw_issue     (aw_issue),
      .i_aw_issue_part(o_m_awuser),
      .o_rd_ready     (o_rd_ready),
      .o_rd_fire      (rd_fire),
      .o_wr_grant     (wr_grant),
      .o_part         (grant_part)
  );

  // DATA RAM READ PORT
  // Forwards and W lines alternate when both want the read port. A W line waiting on the RAM
  // output counts as wanting it, and a forward granted then makes the master read it again.
  logic    fwd_ram_req;
  wb_idx_t fwd_ram_entry;
  logic    fwd_ram_gnt;
  logic    fwd_first_r;
  logic    w_ram_want;
  wb_ram_t ram_wdata;
  wb_ram_t ram_rdata;
  logic    ram_re;
  wb_idx_t ram_raddr;

  always_comb begin
    w_ram_want  = w_ram_req || w_ram_wait;
    fwd_ram_gnt = fwd_ram_req && (!w_ram_want || fwd_first_r);
    w_ram_gnt   = w_ram_req && !fwd_ram_gnt;
    ram_re      = fwd_ram_gnt || w_ram_gnt;
    ram_raddr   = fwd_ram_gnt ? fwd_ram_entry : w_ram_entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fwd_first_r <= 1'b0;
    else if (fwd_ram_req && w_ram_want) fwd_first_r <= !fwd_first_r;
  end

  // Strobes of a full line are all set, whatever the staging line carries
  always_comb begin
    ram_wdata.data = stage_line.data;
    ram_wdata.strb = entry_partial[stage_line.idx] ? stage_line.strb : '1;
  end

  gyb_ram_1r1w #(
      .DEPTH(NUM_WB),
      .WIDTH($bits(wb_ram_t))
  ) u_data_ram (
      .i_clk  (i_clk),
      .i_we   (stage_we),
      .i_waddr(stage_line.idx),
      .i_wdata(ram_wdata),
      .i_wmask({$bits(wb_ram_t){1'b1}}),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  // FORWARDING
  logic fwd_next;

  gyb_wb_fwd u_fwd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_new       (fwd_new),
      .i_new_mshr  (fwd_new_mshr),
      .i_data_valid(data_valid),
      .i_poison    (entry_poison),
      .o_busy      (fwd_busy),
      .o_rd_req    (fwd_ram_req),
      .o_rd_entry  (fwd_ram_entry),
      .i_rd_gnt    (fwd_ram_gnt),
      .i_rd_data   (ram_rdata.data),
      .o_fwd_next  (fwd_next),
      .o_fwd_valid (o_fwd_valid),
      .o_fwd       (o_fwd)
  );

  // AXI4 MASTER
  gyb_axi_master u_master (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ar_push      (rd_fire),
      .i_ar           (ar_req),
      .o_ar_room_nxt  (ar_room_nxt),
      .i_aw_push      (wr_grant),
      .i_aw           (aw_req),
      .i_aw_entry     (aw_entry),
      .o_aw_room_nxt  (aw_room_nxt),
      .o_aw_fire      (aw_fire),
      .o_aw_fire_entry(aw_fire_entry),
      .o_ram_req      (w_ram_req),
      .o_ram_wait     (w_ram_wait),
      .o_ram_entry    (w_ram_entry),
      .i_ram_gnt      (w_ram_gnt),
      .i_ram_lost     (fwd_ram_gnt),
      .i_ram_data     (ram_rdata.data),
      .i_ram_strb     (ram_rdata.strb),
      .i_ram_poison   (w_poison),
      .o_w_taken      (w_taken),
      .o_b_valid      (b_valid),
      .o_b_id         (b_id),
      .o_b_resp       (b_resp),
      .i_r_block      (fwd_next),
      .o_rbeat_valid  (o_rbeat_valid),
      .o_rbeat        (o_rbeat),
      .o_m_awvalid    (o_m_awvalid),
      .i_m_awready    (i_m_awready),
      .o_m_awid       (o_m_awid),
      .o_m_awaddr     (o_m_awaddr),
      .o_m_awlen      (o_m_awlen),
      .o_m_awsize     (o_m_awsize),
      .o_m_awburst    (o_m_awburst),
      .o_m_awuser     (o_m_awuser),
      .o_m_wvalid     (o_m_wvalid),
      .i_m_wready     (i_m_wready),
      .o_m_wdata      (o_m_wdata),
      .o_m_wstrb      (o_m_wstrb),
      .o_m_wlast      (o_m_wlast),
      .o_m_wuser      (o_m_wuser),
      .i_m_bvalid     (i_m_bvalid),
      .o_m_bready     (o_m_bready),
      .i_m_bid        (i_m_bid),
      .i_m_bresp      (i_m_bresp),
      .o_m_arvalid    (o_m_arvalid),
      .i_m_arready    (i_m_arready),
      .o_m_arid       (o_m_arid),
      .o_m_araddr     (o_m_araddr),
      .o_m_arlen      (o_m_arlen),
      .o_m_arsize     (o_m_arsize),
      .o_m_arburst    (o_m_arburst),
      .o_m_aruser     (o_m_aruser),
      .i_m_rvalid     (i_m_rvalid),
      .o_m_rready     (o_m_rready),
      .i_m_rid        (i_m_rid),
      .i_m_rdata      (i_m_rdata),
      .i_m_rresp      (i_m_rresp),
      .i_m_rlast      (i_m_rlast),
      .i_m_ruser      (i_m_ruser)
  );

`ifndef SYNTHESIS
  a_stage_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_stage_ready));

  a_stage_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_stage_ready & ~i_stage_valid) == '0);

  a_ram_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fwd_ram_gnt && w_ram_gnt));

  // The regulator counts each granted request against its partition until the port issues it
  a_ar_push_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fire |-> ar_req.part == grant_part);

  a_aw_push_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_grant |-> aw_req.part == grant_part);

  a_rd_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rd_ready));

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_rd_assert
    // A read may be withdrawn (its bank showed a new lost-line record) but never changed while
    // offered. A withdrawn offer costs no token, as tokens are charged on a taken read only.
    a_rd_request_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_valid[p] && !o_rd_ready[p]) |=> (!i_rd_valid[p] || $stable(
        i_rd[p]
    )));

    a_rd_part :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[p] |-> i_rd[p].part == part_t'(p));
  end

  // Opens of port b carry lines of bank b, which the entry table relies on
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_assert
    a_open_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_open_valid[b] |-> line_bank(
        i_wb_open[b].addr
    ) == bank_t'(b));
  end

  // The forwarded line takes the fill buffer's write port, so no R beat is taken with it
  a_no_beat_with_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fwd_valid |-> !o_m_rready);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stage_assert
    a_stage_request_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_stage_valid[b] && !o_stage_ready[b]) |=> (i_stage_valid[b] && $stable(
        i_stage[b]
    )));
  end

  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_stage_ready == '0) && (o_rd_ready == '0));
`endif

endmodule
