// Gybe-L2 shared cache: four AXI4 slave ports, four banks, one AXI4 master and APB4 registers.
module gyb_l2_top
  import gyb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 SLAVE PORTS
    input  logic [NUM_PORTS-1:0]               i_s_awvalid,
    output logic [NUM_PORTS-1:0]               o_s_awready,
    input  logic [NUM_PORTS-1:0][  S_ID_W-1:0] i_s_awid,
    input  logic [NUM_PORTS-1:0][  ADDR_W-1:0] i_s_awaddr,
    input  logic [NUM_PORTS-1:0][         7:0] i_s_awlen,
    input  logic [NUM_PORTS-1:0][         2:0] i_s_awsize,
    input  logic [NUM_PORTS-1:0][         1:0] i_s_awburst,
    input  logic [NUM_PORTS-1:0]               i_s_awlock,
    input  logic [NUM_PORTS-1:0][         3:0] i_s_awcache,
    input  logic [NUM_PORTS-1:0][         2:0] i_s_awprot,
    input  logic [NUM_PORTS-1:0][  USER_W-1:0] i_s_awuser,
    input  logic [NUM_PORTS-1:0]               i_s_wvalid,
    output logic [NUM_PORTS-1:0]               o_s_wready,
    input  logic [NUM_PORTS-1:0][S_DATA_W-1:0] i_s_wdata,
    input  logic [NUM_PORTS-1:0][S_STRB_W-1:0] i_s_wstrb,
    input  logic [NUM_PORTS-1:0]               i_s_wlast,
    output logic [NUM_PORTS-1:0]               o_s_bvalid,
    input  logic [NUM_PORTS-1:0]               i_s_bready,
    output logic [NUM_PORTS-1:0][  S_ID_W-1:0] o_s_bid,
    output logic [NUM_PORTS-1:0][         1:0] o_s_bresp,
    output logic [NUM_PORTS-1:0]               o_s_buser,
    input  logic [NUM_PORTS-1:0]               i_s_arvalid,
    output logic [NUM_PORTS-1:0]               o_s_arready,
    input  logic [NUM_PORTS-1:0][  S_ID_W-1:0] i_s_arid,
    input  logic [NUM_PORTS-1:0][  ADDR_W-1:0] i_s_araddr,
    input  logic [NUM_PORTS-1:0][         7:0] i_s_arlen,
    input  logic [NUM_PORTS-1:0][         2:0] i_s_arsize,
    input  logic [NUM_PORTS-1:0][         1:0] i_s_arburst,
    input  logic [NUM_PORTS-1:0]               i_s_arlock,
    input  logic [NUM_PORTS-1:0][         3:0] i_s_arcache,
    input  logic [NUM_PORTS-1:0][         2:0] i_s_arprot,
    input  logic [NUM_PORTS-1:0][  USER_W-1:0] i_s_aruser,
    output logic [NUM_PORTS-1:0]               o_s_rvalid,
    input  logic [NUM_PORTS-1:0]               i_s_rready,
    output logic [NUM_PORTS-1:0][  S_ID_W-1:0] o_s_rid,
    output logic [NUM_PORTS-1:0][S_DATA_W-1:0] o_s_rdata,
    output logic [NUM_PORTS-1:0][         1:0] o_s_rresp,
    output logic [NUM_PORTS-1:0]               o_s_rlast,
    output logic [NUM_PORTS-1:0]               o_s_ruser,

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
    input  logic                i_m_ruser,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // INTERRUPTS
    output logic o_irq_ce,
    output logic o_irq_ue
);

  // CONFIGURATION
  cfg_t                     cfg;
  cfg_cmd_t                 cfg_cmd;
  logic     [NUM_BANKS-1:0] bank_init_done;
  logic                     ports_enable;

  assign ports_enable = &bank_init_done;

  // PORT TO BANK REQUESTS
  logic            [     NUM_PORTS-1:0]                port_req_valid;
  bank_t           [     NUM_PORTS-1:0]                port_req_bank;
  port_req_t       [     NUM_PORTS-1:0]                port_req;
  logic            [     NUM_PORTS-1:0]                port_req_grant;
  logic            [     NUM_BANKS-1:0][NUM_PORTS-1:0] arb_req_valid;
  port_req_t       [     NUM_BANKS-1:0][NUM_PORTS-1:0] arb_req;
  logic            [     NUM_BANKS-1:0][NUM_PORTS-1:0] arb_req_grant;
  logic            [     NUM_PORTS-1:0]                fill_ports;

  // RESULTS
  logic            [     NUM_BANKS-1:0]                bank_rsp_valid;
  bank_rsp_t       [     NUM_BANKS-1:0]                bank_rsp;
  logic            [     NUM_PORTS-1:0]                port_rsp_valid;
  port_rsp_t       [     NUM_PORTS-1:0]                port_rsp;
  logic            [     NUM_BANKS-1:0]                wake_valid;
  wake_t           [     NUM_BANKS-1:0]                wake;
  logic                                                free_evt;

  // BANK OPS
  logic            [     NUM_BANKS-1:0]                op_valid;
  bank_op_t        [     NUM_BANKS-1:0]                op;
  logic            [     NUM_BANKS-1:0]                fill_slot;
  logic            [     NUM_BANKS-1:0]                fill_valid;
  fill_op_t                                            fill;
  line_t                                               fill_line;
  logic            [     NUM_BANKS-1:0]                inj_drop;
  logic            [     NUM_BANKS-1:0]                maint_iop_valid;
  iop_t            [     NUM_BANKS-1:0]                maint_iop;
  logic            [     NUM_BANKS-1:0]                maint_iop_ready;
  logic            [     NUM_BANKS-1:0]                err_iop_valid;
  iop_t            [     NUM_BANKS-1:0]                err_iop;
  logic            [     NUM_BANKS-1:0]                err_iop_ready;

  // ALLOCATION AND FILL
  logic            [     NUM_BANKS-1:0]                alloc_valid;
  alloc_req_t      [     NUM_BANKS-1:0]                alloc;
  logic            [     NUM_BANKS-1:0]                ans_valid;
  alloc_ans_t      [     NUM_BANKS-1:0]                ans;
  logic            [     NUM_BANKS-1:0]                mshr_free_valid;
  mshr_idx_t       [     NUM_BANKS-1:0]                mshr_free_idx;
  logic            [     NUM_BANKS-1:0]                wb_open_valid;
  wb_open_t        [     NUM_BANKS-1:0]                wb_open;
  logic            [        NUM_WB-1:0]                wb_free;
  logic            [     NUM_BANKS-1:0]                stage_valid;
  stage_line_t     [     NUM_BANKS-1:0]                stage;
  logic            [     NUM_BANKS-1:0]                stage_ready;

  // FORWARDING
  fwd_ans_e        [     NUM_BANKS-1:0]                fwd_ans;
  logic                                                fwdq_valid;
  fwd_query_t                                          fwdq;
  fwd_ans_e                                            fwdq_ans;
  logic            [      NUM_MSHR-1:0]                mshr_rd_live;
  logic            [     NUM_BANKS-1:0]                wb_dep_valid;
  wb_rd_dep_t      [     NUM_BANKS-1:0]                wb_dep;
  logic                                                fwd_valid;
  fwd_line_t                                           fwd;
  logic                                                wb_done;

  // DOWNSTREAM READS
  logic            [     NUM_PARTS-1:0]                dram_rd_valid;
  dram_rd_t        [     NUM_PARTS-1:0]                dram_rd;
  logic            [     NUM_PARTS-1:0]                dram_rd_ready;
  logic                                                dram_rbeat_valid;
  dram_rbeat_t                                         dram_rbeat;

  // EVENTS
  stat_evt_t       [     NUM_BANKS-1:0]                stat_evt;
  logic            [      NUM_MSHR-1:0]                mshr_busy;
  logic            [      NUM_MSHR-1:0]                mshr_unusable;
  logic                                                rd_timeout_evt;
  logic                                                wr_timeout_evt;
  logic                                                wr_error_evt;
  logic                                                rd_error_evt;

  // MAINTENANCE
  logic                                                maint_start;
  maint_cmd_t                                          maint_cmd;
  part_table_t                                         shadow_table;
  part_t                                               shadow_pool;
  maint_status_t                                       maint_status;
  logic                                                maint_swap;
  logic            [     NUM_BANKS-1:0][ NUM_WAYS-1:0] retired;
  logic                                                maint_hold;
  maint_restrict_t [     NUM_BANKS-1:0]                maint_restrict;
  maint_ctx_t      [     NUM_BANKS-1:0]                maint_ctx;
  logic            [     NUM_BANKS-1:0]                maint_rsp_valid;
  maint_rsp_t      [     NUM_BANKS-1:0]                maint_rsp;

  gyb_maint u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_start      (maint_start),
      .i_cmd        (maint_cmd),
      .i_shadow     (shadow_table),
      .i_shadow_pool(shadow_pool),
      .o_status     (maint_status),
      .o_retired    (retired),
      .o_swap       (maint_swap),
      .o_hold       (maint_hold),
      .o_restrict   (maint_restrict),
      .o_ctx        (maint_ctx),
      .o_iop_valid  (maint_iop_valid),
      .o_iop        (maint_iop),
      .i_iop_ready  (maint_iop_ready),
      .i_rsp_valid  (maint_rsp_valid),
      .i_rsp        (maint_rsp)
  );

  // ERROR UNIT
  err_evt_t      [NUM_BANKS-1:0] bank_err;
  dram_err_evt_t                 mshr_err;
  dram_err_evt_t                 wbuf_err;
  lost_tab_t     [NUM_BANKS-1:0] lost;
  logic          [NUM_BANKS-1:0] lost_new;
  ereg_req_t                     ereg_req;
  ereg_rsp_t                     ereg_rsp;
  logic                          ce_evt;
  logic                          ue_evt;
  logic                          retire_valid;
  retire_req_t                   retire;
  logic                          retire_ack;
  hold_rel_t                     hold_rel;
  hold_rel_ans_t                 hold_rel_ans;
  hold_status_t                  hold_status;

  gyb_err u_err (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_init_done   (ports_enable),
      .i_bank_err    (bank_err),
      .i_mshr_err    (mshr_err),
      .i_wbuf_err    (wbuf_err),
      .o_lost        (lost),
      .o_lost_new    (lost_new),
      .i_inj_drop    (inj_drop),
      .i_hold_rel    (hold_rel),
      .o_hold_rel_ans(hold_rel_ans),
      .i_hold_status (hold_status),
      .o_iop_valid   (err_iop_valid),
      .o_iop         (err_iop),
      .i_iop_ready   (err_iop_ready),
      .i_ereg        (ereg_req),
      .o_ereg        (ereg_rsp),
      .o_ce_evt      (ce_evt),
      .o_ue_evt      (ue_evt),
      .o_retire_valid(retire_valid),
      .o_retire      (retire),
      .i_retire_ack  (retire_ack)
  );

  // RESET GATING
  // Synchronous resets leave the handshake flops set during the first reset cycle, so every
  // AXI valid and ready is also gated by i_rst_n and no handshake completes in reset.
  logic [NUM_PORTS-1:0] s_awready;
  logic [NUM_PORTS-1:0] s_wready;
  logic [NUM_PORTS-1:0] s_bvalid;
  logic [NUM_PORTS-1:0] s_arready;
  logic [NUM_PORTS-1:0] s_rvalid;
  logic                 m_awvalid;
  logic                 m_wvalid;
  logic                 m_bready;
  logic                 m_arvalid;
  logic                 m_rready;

  assign o_s_awready = s_awready & {NUM_PORTS{i_rst_n}};
  assign o_s_wready  = s_wready & {NUM_PORTS{i_rst_n}};
  assign o_s_bvalid  = s_bvalid & {NUM_PORTS{i_rst_n}};
  assign o_s_arready = s_arready & {NUM_PORTS{i_rst_n}};
  assign o_s_rvalid  = s_rvalid & {NUM_PORTS{i_rst_n}};
  assign o_m_awvalid = m_awvalid & i_rst_n;
  assign o_m_wvalid  = m_wvalid & i_rst_n;
  assign o_m_bready  = m_bready & i_rst_n;
  assign o_m_arvalid = m_arvalid & i_rst_n;
  assign o_m_rready  = m_rready & i_rst_n;

  // PORT SLICES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    gyb_port #(
        .PORT_INDEX(p)
    ) u_port (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (ports_enable),
        .i_cfg       (cfg),
        .i_awvalid   (i_s_awvalid[p]),
        .o_awready   (s_awready[p]),
        .i_awid      (i_s_awid[p]),
        .i_awaddr    (i_s_awaddr[p]),
        .i_awlen     (i_s_awlen[p]),
        .i_awsize    (i_s_awsize[p]),
        .i_awburst   (i_s_awburst[p]),
        .i_awlock    (i_s_awlock[p]),
        .i_awcache   (i_s_awcache[p]),
        .i_awprot    (i_s_awprot[p]),
        .i_awuser    (i_s_awuser[p]),
        .i_wvalid    (i_s_wvalid[p]),
        .o_wready    (s_wready[p]),
        .i_wdata     (i_s_wdata[p]),
        .i_wstrb     (i_s_wstrb[p]),
        .i_wlast     (i_s_wlast[p]),
        .o_bvalid    (s_bvalid[p]),
        .i_bready    (i_s_bready[p]),
        .o_bid       (o_s_bid[p]),
        .o_bresp     (o_s_bresp[p]),
        .o_buser     (o_s_buser[p]),
        .i_arvalid   (i_s_arvalid[p]),
        .o_arready   (s_arready[p]),
        .i_arid      (i_s_arid[p]),
        .i_araddr    (i_s_araddr[p]),
        .i_arlen     (i_s_arlen[p]),
        .i_arsize    (i_s_arsize[p]),
        .i_arburst   (i_s_arburst[p]),
        .i_arlock    (i_s_arlock[p]),
        .i_arcache   (i_s_arcache[p]),
        .i_arprot    (i_s_arprot[p]),
        .i_aruser    (i_s_aruser[p]),
        .o_rvalid    (s_rvalid[p]),
        .i_rready    (i_s_rready[p]),
        .o_rid       (o_s_rid[p]),
        .o_rdata     (o_s_rdata[p]),
        .o_rresp     (o_s_rresp[p]),
        .o_rlast     (o_s_rlast[p]),
        .o_ruser     (o_s_ruser[p]),
        .o_req_valid (port_req_valid[p]),
        .o_req_bank  (port_req_bank[p]),
        .o_req       (port_req[p]),
        .i_req_grant (port_req_grant[p]),
        .i_rsp_valid (port_rsp_valid[p]),
        .i_rsp       (port_rsp[p]),
        .i_wake_valid(wake_valid),
        .i_wake      (wake),
        .i_free_evt  (free_evt)
    );
  end

  // REQUEST ROUTING
  // A port's offer is hidden from every arbiter in the cycle a fill for one of its requests is
  // issued, so the fill's result and a result of the port never leave their banks in one cycle.
  always_comb begin
    port_req_grant = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        arb_req_valid[b][p] = port_req_valid[p] && (port_req_bank[p] == bank_t'(b)) &&
            !fill_ports[p];
        arb_req[b][p] = port_req[p];
        port_req_grant[p] = port_req_grant[p] || arb_req_grant[b][p];
      end
    end
  end

  // RESULT ROUTING
  // Each result goes to its own port and each wake to every port, in the cycle it leaves B5.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] rsp_sel;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wake_valid[b] = bank_rsp_valid[b] && bank_rsp[b].wake;
      wake[b].mref  = bank_rsp[b].wake_ref;
      wake[b].resp  = bank_rsp[b].wake_resp;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_rsp[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rsp_sel[p][b] = bank_rsp_valid[b] && (bank_rsp[b].res != RES_NONE) &&
            (bank_rsp[b].port == port_t'(p));
        port_rsp[p].res = res_e'(port_rsp[p].res | (bank_rsp[b].res & {3{rsp_sel[p][b]}}));
        port_rsp[p].rtag = port_rsp[p].rtag | (bank_rsp[b].rtag & {REQ_TAG_W{rsp_sel[p][b]}});
        port_rsp[p].concl = port_rsp[p].concl | (bank_rsp[b].concl && rsp_sel[p][b]);
        port_rsp[p].hit = port_rsp[p].hit | (bank_rsp[b].hit && rsp_sel[p][b]);
        port_rsp[p].resp = axi_resp_e'(port_rsp[p].resp | (bank_rsp[b].resp & {2{rsp_sel[p][b]}}));
        port_rsp[p].mref = port_rsp[p].mref |
            (bank_rsp[b].mref & {$bits(mshr_ref_t) {rsp_sel[p][b]}});
        port_rsp[p].data = port_rsp[p].data | (bank_rsp[b].data & {LINE_W{rsp_sel[p][b]}});
      end
      port_rsp_valid[p] = |rsp_sel[p];
    end
  end

  // BANKS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    gyb_bank_arb #(
        .BANK_INDEX(b)
    ) u_arb (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (cfg),
        .i_init_done  (bank_init_done[b]),
        .i_req_valid  (arb_req_valid[b]),
        .i_req        (arb_req[b]),
        .o_req_grant  (arb_req_grant[b]),
        .o_fill_slot  (fill_slot[b]),
        .i_fill_valid (fill_valid[b]),
        .i_fill       (fill),
        .i_port_held  (fill_ports),
        .i_maint_valid(maint_iop_valid[b]),
        .i_maint      (maint_iop[b]),
        .o_maint_ready(maint_iop_ready[b]),
        .i_err_valid  (err_iop_valid[b]),
        .i_err        (err_iop[b]),
        .o_err_ready  (err_iop_ready[b]),
        .i_hold       (maint_hold),
        .i_restrict   (maint_restrict[b]),
        .o_op_valid   (op_valid[b]),
        .o_op         (op[b])
    );

    gyb_bank #(
        .BANK_INDEX(b)
    ) u_bank (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (bank_init_done[b]),
        .i_op_valid       (op_valid[b]),
        .i_op             (op[b]),
        .i_fill_line      (fill_line),
        .o_alloc_valid    (alloc_valid[b]),
        .o_alloc          (alloc[b]),
        .i_ans_valid      (ans_valid[b]),
        .i_ans            (ans[b]),
        .o_mshr_free_valid(mshr_free_valid[b]),
        .o_mshr_free_idx  (mshr_free_idx[b]),
        .o_stage_valid    (stage_valid[b]),
        .o_stage          (stage[b]),
        .i_stage_ready    (stage_ready[b]),
        .o_rsp_valid      (bank_rsp_valid[b]),
        .o_rsp            (bank_rsp[b]),
        .o_stat           (stat_evt[b]),
        .i_mctx           (maint_ctx[b]),
        .o_maint_valid    (maint_rsp_valid[b]),
        .o_maint          (maint_rsp[b]),
        .o_err            (bank_err[b]),
        .o_inj_drop       (inj_drop[b]),
        .i_lost           (lost[b])
    );
  end

  // MSHR AND FILL UNIT
  gyb_mshr u_mshr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (cfg),
      .i_cmd            (cfg_cmd),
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
      .i_port_offer     (port_req_valid),
      .i_port_grant     (port_req_grant),
      .i_fwd_ans        (fwd_ans),
      .o_fwdq_valid     (fwdq_valid),
      .o_fwdq           (fwdq),
      .i_fwdq_ans       (fwdq_ans),
      .i_fwd_valid      (fwd_valid),
      .i_fwd            (fwd),
      .i_wb_done        (wb_done),
      .i_lost           (lost),
      .i_lost_new       (lost_new),
      .o_rd_valid       (dram_rd_valid),
      .o_rd             (dram_rd),
      .i_rd_ready       (dram_rd_ready),
      .i_rbeat_valid    (dram_rbeat_valid),
      .i_rbeat          (dram_rbeat),
      .o_free_evt       (free_evt),
      .o_busy           (mshr_busy),
      .o_unusable       (mshr_unusable),
      .o_rd_live        (mshr_rd_live),
      .o_rd_timeout_evt (rd_timeout_evt),
      .o_rd_error_evt   (rd_error_evt),
      .o_err            (mshr_err)
  );

  // WRITEBACK BUFFER AND MASTER
  gyb_wbuf u_wbuf (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (cfg),
      .i_cmd           (cfg_cmd),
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
      .i_rd_live       (mshr_rd_live),
      .o_hold_rel      (hold_rel),
      .i_hold_rel_ans  (hold_rel_ans),
      .o_hold_status   (hold_status),
      .i_rd_valid      (dram_rd_valid),
      .i_rd            (dram_rd),
      .o_rd_ready      (dram_rd_ready),
      .o_rbeat_valid   (dram_rbeat_valid),
      .o_rbeat         (dram_rbeat),
      .o_wr_timeout_evt(wr_timeout_evt),
      .o_wr_error_evt  (wr_error_evt),
      .o_err           (wbuf_err),
      .o_m_awvalid     (m_awvalid),
      .i_m_awready     (i_m_awready),
      .o_m_awid        (o_m_awid),
      .o_m_awaddr      (o_m_awaddr),
      .o_m_awlen       (o_m_awlen),
      .o_m_awsize      (o_m_awsize),
      .o_m_awburst     (o_m_awburst),
      .o_m_awuser      (o_m_awuser),
      .o_m_wvalid      (m_wvalid),
      .i_m_wready      (i_m_wready),
      .o_m_wdata       (o_m_wdata),
      .o_m_wstrb       (o_m_wstrb),
      .o_m_wlast       (o_m_wlast),
      .o_m_wuser       (o_m_wuser),
      .i_m_bvalid      (i_m_bvalid),
      .o_m_bready      (m_bready),
      .i_m_bid         (i_m_bid),
      .i_m_bresp       (i_m_bresp),
      .o_m_arvalid     (m_arvalid),
      .i_m_arready     (i_m_arready),
      .o_m_arid        (o_m_arid),
      .o_m_araddr      (o_m_araddr),
      .o_m_arlen       (o_m_arlen),
      .o_m_arsize      (o_m_arsize),
      .o_m_arburst     (o_m_arburst),
      .o_m_aruser      (o_m_aruser),
      .i_m_rvalid      (i_m_rvalid),
      .o_m_rready      (m_rready),
      .i_m_rid         (i_m_rid),
      .i_m_rdata       (i_m_rdata),
      .i_m_rresp       (i_m_rresp),
      .i_m_rlast       (i_m_rlast),
      .i_m_ruser       (i_m_ruser)
  );

  // REGISTERS AND STATISTICS
  gyb_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_pready        (o_pready),
      .o_prdata        (o_prdata),
      .o_pslverr       (o_pslverr),
      .o_cfg           (cfg),
      .o_cmd           (cfg_cmd),
      .i_init_done     (ports_enable),
      .i_stat          (stat_evt),
      .i_mshr_busy     (mshr_busy),
      .i_mshr_unusable (mshr_unusable),
      .i_rd_timeout_evt(rd_timeout_evt),
      .i_rd_error_evt  (rd_error_evt),
      .i_wr_timeout_evt(wr_timeout_evt),
      .i_wr_error_evt  (wr_error_evt),
      .o_irq_ce        (o_irq_ce),
      .o_irq_ue        (o_irq_ue),
      .o_maint_start   (maint_start),
      .o_maint_cmd     (maint_cmd),
      .o_shadow        (shadow_table),
      .o_shadow_pool   (shadow_pool),
      .i_maint_status  (maint_status),
      .i_maint_swap    (maint_swap),
      .i_retired       (retired),
      .o_ereg          (ereg_req),
      .i_ereg          (ereg_rsp),
      .i_ce_evt        (ce_evt),
      .i_ue_evt        (ue_evt),
      .i_retire_valid  (retire_valid),
      .i_retire        (retire),
      .o_retire_ack    (retire_ack)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] offer_seen;

  always_comb begin
    offer_seen = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      offer_seen = offer_seen | arb_req_valid[b];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_one_result :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rsp_sel[p]))
    else $error("port %0d has results from banks %b in one cycle", p, rsp_sel[p]);
    a_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        offer_seen[p] && !port_req_grant[p] |=> (offer_seen[p] || fill_ports[p]) && $stable(
        port_req[p]
    ) && $stable(
        port_req_bank[p]
    ));
    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {arb_req_grant[3][p], arb_req_grant[2][p], arb_req_grant[1][p], arb_req_grant[0][p]}
    ));
  end

  // At most one fill per cycle over all banks, each into a slot its bank announced a cycle
  // before, taken in that cycle while the primary's port withholds its offer
  a_one_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fill_valid));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_fill_checks
    a_fill_announced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid[b] |-> $past(
        fill_slot[b]
    ));
    a_fill_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_valid[b] |=> op_valid[b] && (op[b].op == OP_FILL) && (op[b].mref == $past(fill.mref)));
    a_fill_port_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_valid[b] && fill.prim_valid |-> fill_ports[fill.prim_port] && (arb_req_grant[b] == '0));
  end

  a_held_port_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_ports & port_req_grant) == '0);

  // Every port grant has its result RSP_DELAY cycles later in the same bank, and every result
  // without a wake belongs to such a grant.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    logic     [RSP_DELAY-1:0] granted_r;
    port_t    [RSP_DELAY-1:0] grant_port_r;
    req_tag_t [RSP_DELAY-1:0] grant_rtag_r;
    port_t                    grant_port;

    always_comb begin
      grant_port = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arb_req_grant[b][p]) begin
          grant_port = port_t'(p);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        granted_r <= '0;
      end else begin
        granted_r <= {granted_r[RSP_DELAY-2:0], |arb_req_grant[b]};
      end
      grant_port_r <= {grant_port_r[RSP_DELAY-2:0], grant_port};
      grant_rtag_r <= {grant_rtag_r[RSP_DELAY-2:0], port_req[grant_port].rtag};
    end

    a_grant_answered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        granted_r[RSP_DELAY-1] |-> bank_rsp_valid[b] && (bank_rsp[b].res != RES_NONE) &&
        !bank_rsp[b].wake && (bank_rsp[b].port == grant_port_r[RSP_DELAY-1]) &&
        (bank_rsp[b].rtag == grant_rtag_r[RSP_DELAY-1]));
    a_result_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_rsp_valid[b] && (bank_rsp[b].res != RES_NONE) && !bank_rsp[b].wake |->
        granted_r[RSP_DELAY-1]);
  end

  // READ AND WRITE ORDER OF ONE LINE
  // Reads in flight from their AR handshake to their last beat, while their MSHR's read lasts.
  // Writes in flight from their AW handshake to their B, or to the free of their entry after a
  // firmware release.
  logic       [NUM_MSHR-1:0] rd_fly_r;
  line_addr_t [NUM_MSHR-1:0] rd_fly_addr_r;
  gen_t       [NUM_MSHR-1:0] rd_fly_gen_r;
  logic       [  NUM_WB-1:0] wr_fly_r;
  line_addr_t [  NUM_WB-1:0] wr_fly_addr_r;
  line_addr_t                ar_line;
  line_addr_t                aw_line;
  logic                      aw_meets_read;
  logic                      ar_meets_write;

  assign ar_line = o_m_araddr[ADDR_W-1:OFFSET_W];
  assign aw_line = o_m_awaddr[ADDR_W-1:OFFSET_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fly_r <= '0;
      wr_fly_r <= '0;
    end else begin
      rd_fly_r <= rd_fly_r & mshr_rd_live;
      if (i_m_rvalid && o_m_rready && i_m_rlast
          && (rd_fly_gen_r[i_m_rid[MSHR_W-1:0]] == i_m_rid[MSHR_W+:GEN_W])) begin
        rd_fly_r[i_m_rid[MSHR_W-1:0]] <= 1'b0;
      end
      if (o_m_arvalid && i_m_arready) begin
        rd_fly_r[o_m_arid[MSHR_W-1:0]]      <= 1'b1;
        rd_fly_addr_r[o_m_arid[MSHR_W-1:0]] <= ar_line;
        rd_fly_gen_r[o_m_arid[MSHR_W-1:0]]  <= o_m_arid[MSHR_W+:GEN_W];
      end
      wr_fly_r <= wr_fly_r & ~wb_free;
      if (i_m_bvalid && o_m_bready) wr_fly_r[i_m_bid[WB_W-1:0]] <= 1'b0;
      if (o_m_awvalid && i_m_awready) begin
        wr_fly_r[o_m_awid[WB_W-1:0]]      <= 1'b1;
        wr_fly_addr_r[o_m_awid[WB_W-1:0]] <= aw_line;
      end
    end
  end

  always_comb begin
    aw_meets_read  = o_m_arvalid && (ar_line == aw_line);
    ar_meets_write = o_m_awvalid && (aw_line == ar_line);
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (dram_rd_valid[p] && (dram_rd[p].addr == aw_line)) aw_meets_read = 1'b1;
    end
    for (int m = 0; m < NUM_MSHR; m++) begin
      if (rd_fly_r[m] && (rd_fly_addr_r[m] == aw_line)) aw_meets_read = 1'b1;
    end
    for (int e = 0; e < NUM_WB; e++) begin
      if (wr_fly_r[e] && (wr_fly_addr_r[e] == ar_line)) ar_meets_write = 1'b1;
    end
  end

  // No AW of a line while a read of it is offered, in the AR register or in flight
  a_no_aw_over_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && i_m_awready |-> !aw_meets_read);

  // No AR of a line while a write of it is in the AW register or in flight
  a_no_ar_over_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && i_m_arready |-> !ar_meets_write);
`endif

endmodule
