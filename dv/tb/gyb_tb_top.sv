// Top-level testbench of the cache.
module gyb_tb_top;
  import gyb_pkg::*;
  import gyb_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(negedge clk) cycle = cycle + 1;

  // SLAVE PORT SIGNALS
  wire [NUM_PORTS-1:0]               s_awvalid;
  wire [NUM_PORTS-1:0]               s_awready;
  wire [NUM_PORTS-1:0][  S_ID_W-1:0] s_awid;
  wire [NUM_PORTS-1:0][  ADDR_W-1:0] s_awaddr;
  wire [NUM_PORTS-1:0][         7:0] s_awlen;
  wire [NUM_PORTS-1:0][         2:0] s_awsize;
  wire [NUM_PORTS-1:0][         1:0] s_awburst;
  wire [NUM_PORTS-1:0]               s_awlock;
  wire [NUM_PORTS-1:0][         3:0] s_awcache;
  wire [NUM_PORTS-1:0][         2:0] s_awprot;
  wire [NUM_PORTS-1:0][  USER_W-1:0] s_awuser;
  wire [NUM_PORTS-1:0]               s_wvalid;
  wire [NUM_PORTS-1:0]               s_wready;
  wire [NUM_PORTS-1:0][S_DATA_W-1:0] s_wdata;
  wire [NUM_PORTS-1:0][S_STRB_W-1:0] s_wstrb;
  wire [NUM_PORTS-1:0]               s_wlast;
  wire [NUM_PORTS-1:0]               s_bvalid;
  wire [NUM_PORTS-1:0]               s_bready;
  wire [NUM_PORTS-1:0][  S_ID_W-1:0] s_bid;
  wire [NUM_PORTS-1:0][         1:0] s_bresp;
  wire [NUM_PORTS-1:0]               s_buser;
  wire [NUM_PORTS-1:0]               s_arvalid;
  wire [NUM_PORTS-1:0]               s_arready;
  wire [NUM_PORTS-1:0][  S_ID_W-1:0] s_arid;
  wire [NUM_PORTS-1:0][  ADDR_W-1:0] s_araddr;
  wire [NUM_PORTS-1:0][         7:0] s_arlen;
  wire [NUM_PORTS-1:0][         2:0] s_arsize;
  wire [NUM_PORTS-1:0][         1:0] s_arburst;
  wire [NUM_PORTS-1:0]               s_arlock;
  wire [NUM_PORTS-1:0][         3:0] s_arcache;
  wire [NUM_PORTS-1:0][         2:0] s_arprot;
  wire [NUM_PORTS-1:0][  USER_W-1:0] s_aruser;
  wire [NUM_PORTS-1:0]               s_rvalid;
  wire [NUM_PORTS-1:0]               s_rready;
  wire [NUM_PORTS-1:0][  S_ID_W-1:0] s_rid;
  wire [NUM_PORTS-1:0][S_DATA_W-1:0] s_rdata;
  wire [NUM_PORTS-1:0][         1:0] s_rresp;
  wire [NUM_PORTS-1:0]               s_rlast;
  wire [NUM_PORTS-1:0]               s_ruser;

  // MASTER PORT SIGNALS
  wire                               m_awvalid;
  wire                               m_awready;
  wire [   M_ID_W-1:0]               m_awid;
  wire [   ADDR_W-1:0]               m_awaddr;
  wire [          7:0]               m_awlen;
  wire [          2:0]               m_awsize;
  wire [          1:0]               m_awburst;
  wire [   USER_W-1:0]               m_awuser;
  wire                               m_wvalid;
  wire                               m_wready;
  wire [ M_DATA_W-1:0]               m_wdata;
  wire [ M_STRB_W-1:0]               m_wstrb;
  wire                               m_wlast;
  wire                               m_wuser;
  wire                               m_bvalid;
  wire                               m_bready;
  wire [   M_ID_W-1:0]               m_bid;
  wire [          1:0]               m_bresp;
  wire                               m_arvalid;
  wire                               m_arready;
  wire [   M_ID_W-1:0]               m_arid;
  wire [   ADDR_W-1:0]               m_araddr;
  wire [          7:0]               m_arlen;
  wire [          2:0]               m_arsize;
  wire [          1:0]               m_arburst;
  wire [   USER_W-1:0]               m_aruser;
  wire                               m_rvalid;
  wire                               m_rready;
  wire [   M_ID_W-1:0]               m_rid;
  wire [ M_DATA_W-1:0]               m_rdata;
  wire [          1:0]               m_rresp;
  wire                               m_rlast;
  wire                               m_ruser;

  wire                               irq_ce;
  wire                               irq_ue;

  gyb_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // DEVICE UNDER TEST
  gyb_l2_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_s_awvalid(s_awvalid),
      .o_s_awready(s_awready),
      .i_s_awid   (s_awid),
      .i_s_awaddr (s_awaddr),
      .i_s_awlen  (s_awlen),
      .i_s_awsize (s_awsize),
      .i_s_awburst(s_awburst),
      .i_s_awlock (s_awlock),
      .i_s_awcache(s_awcache),
      .i_s_awprot (s_awprot),
      .i_s_awuser (s_awuser),
      .i_s_wvalid (s_wvalid),
      .o_s_wready (s_wready),
      .i_s_wdata  (s_wdata),
      .i_s_wstrb  (s_wstrb),
      .i_s_wlast  (s_wlast),
      .o_s_bvalid (s_bvalid),
      .i_s_bready (s_bready),
      .o_s_bid    (s_bid),
      .o_s_bresp  (s_bresp),
      .o_s_buser  (s_buser),
      .i_s_arvalid(s_arvalid),
      .o_s_arready(s_arready),
      .i_s_arid   (s_arid),
      .i_s_araddr (s_araddr),
      .i_s_arlen  (s_arlen),
      .i_s_arsize (s_arsize),
      .i_s_arburst(s_arburst),
      .i_s_arlock (s_arlock),
      .i_s_arcache(s_arcache),
      .i_s_arprot (s_arprot),
      .i_s_aruser (s_aruser),
      .o_s_rvalid (s_rvalid),
      .i_s_rready (s_rready),
      .o_s_rid    (s_rid),
      .o_s_rdata  (s_rdata),
      .o_s_rresp  (s_rresp),
      .o_s_rlast  (s_rlast),
      .o_s_ruser  (s_ruser),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awuser (m_awuser),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (m_wready),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .o_m_wuser  (m_wuser),
      .i_m_bvalid (m_bvalid),
      .o_m_bready (m_bready),
      .i_m_bid    (m_bid),
      .i_m_bresp  (m_bresp),
      .o_m_arvalid(m_arvalid),
      .i_m_arready(m_arready),
      .o_m_arid   (m_arid),
      .o_m_araddr (m_araddr),
      .o_m_arlen  (m_arlen),
      .o_m_arsize (m_arsize),
      .o_m_arburst(m_arburst),
      .o_m_aruser (m_aruser),
      .i_m_rvalid (m_rvalid),
      .o_m_rready (m_rready),
      .i_m_rid    (m_rid),
      .i_m_rdata  (m_rdata),
      .i_m_rresp  (m_rresp),
      .i_m_rlast  (m_rlast),
      .i_m_ruser  (m_ruser),
      .i_psel     (apb.psel),
      .i_penable  (apb.penable),
      .i_pwrite   (apb.pwrite),
      .i_paddr    (apb.paddr),
      .i_pwdata   (apb.pwdata),
      .i_pstrb    (apb.pstrb),
      .i_pprot    (apb.pprot),
      .o_pready   (apb.pready),
      .o_prdata   (apb.prdata),
      .o_pslverr  (apb.pslverr),
      .o_irq_ce   (irq_ce),
      .o_irq_ue   (irq_ue)
  );

  // CORE AGENTS AND PORT CHECKS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_core
    gyb_core_agent #(
        .PORT(p)
    ) u_core (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .o_awvalid(s_awvalid[p]),
        .i_awready(s_awready[p]),
        .o_awid   (s_awid[p]),
        .o_awaddr (s_awaddr[p]),
        .o_awlen  (s_awlen[p]),
        .o_awsize (s_awsize[p]),
        .o_awburst(s_awburst[p]),
        .o_awlock (s_awlock[p]),
        .o_awcache(s_awcache[p]),
        .o_awprot (s_awprot[p]),
        .o_awuser (s_awuser[p]),
        .o_wvalid (s_wvalid[p]),
        .i_wready (s_wready[p]),
        .o_wdata  (s_wdata[p]),
        .o_wstrb  (s_wstrb[p]),
        .o_wlast  (s_wlast[p]),
        .i_bvalid (s_bvalid[p]),
        .o_bready (s_bready[p]),
        .i_bid    (s_bid[p]),
        .i_bresp  (s_bresp[p]),
        .i_buser  (s_buser[p]),
        .o_arvalid(s_arvalid[p]),
        .i_arready(s_arready[p]),
        .o_arid   (s_arid[p]),
        .o_araddr (s_araddr[p]),
        .o_arlen  (s_arlen[p]),
        .o_arsize (s_arsize[p]),
        .o_arburst(s_arburst[p]),
        .o_arlock (s_arlock[p]),
        .o_arcache(s_arcache[p]),
        .o_arprot (s_arprot[p]),
        .o_aruser (s_aruser[p]),
        .i_rvalid (s_rvalid[p]),
        .o_rready (s_rready[p]),
        .i_rid    (s_rid[p]),
        .i_rdata  (s_rdata[p]),
        .i_rresp  (s_rresp[p]),
        .i_rlast  (s_rlast[p]),
        .i_ruser  (s_ruser[p])
    );

    gyb_axi_checker #(
        .WIDTH(S_ID_W + ADDR_W + 8 + 3 + 2 + 1 + USER_W),
        .NAME($sformatf("port%0d AW", p)),
        .DUT_READY(1'b1)
    ) u_chk_aw (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(s_awvalid[p]),
        .i_ready(s_awready[p]),
        .i_payload({
          s_awid[p], s_awaddr[p], s_awlen[p], s_awsize[p], s_awburst[p], s_awlock[p], s_awuser[p]
        })
    );

    gyb_axi_checker #(
        .WIDTH(S_DATA_W + S_STRB_W + 1),
        .NAME($sformatf("port%0d W", p)),
        .DUT_READY(1'b1)
    ) u_chk_w (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid  (s_wvalid[p]),
        .i_ready  (s_wready[p]),
        .i_payload({s_wdata[p], s_wstrb[p], s_wlast[p]})
    );

    gyb_axi_checker #(
        .WIDTH(S_ID_W + 2 + 1),
        .NAME($sformatf("port%0d B", p)),
        .DUT_VALID(1'b1)
    ) u_chk_b (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid  (s_bvalid[p]),
        .i_ready  (s_bready[p]),
        .i_payload({s_bid[p], s_bresp[p], s_buser[p]})
    );

    gyb_axi_checker #(
        .WIDTH(S_ID_W + ADDR_W + 8 + 3 + 2 + 1 + USER_W),
        .NAME($sformatf("port%0d AR", p)),
        .DUT_READY(1'b1)
    ) u_chk_ar (
        .i_clk(clk),
        .i_rst_n(rst_n),
        .i_valid(s_arvalid[p]),
        .i_ready(s_arready[p]),
        .i_payload({
          s_arid[p], s_araddr[p], s_arlen[p], s_arsize[p], s_arburst[p], s_arlock[p], s_aruser[p]
        })
    );

    gyb_axi_checker #(
        .WIDTH(S_ID_W + S_DATA_W + 2 + 1 + 1),
        .NAME($sformatf("port%0d R", p)),
        .DUT_VALID(1'b1)
    ) u_chk_r (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_valid  (s_rvalid[p]),
        .i_ready  (s_rready[p]),
        .i_payload({s_rid[p], s_rdata[p], s_rresp[p], s_rlast[p], s_ruser[p]})
    );
  end

  // LPDDR5 CONTROLLER
  gyb_dram_model u_dram (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_awuser (m_awuser),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .i_wuser  (m_wuser),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .i_arvalid(m_arvalid),
      .o_arready(m_arready),
      .i_arid   (m_arid),
      .i_araddr (m_araddr),
      .i_arlen  (m_arlen),
      .i_arsize (m_arsize),
      .i_arburst(m_arburst),
      .i_aruser (m_aruser),
      .o_rvalid (m_rvalid),
      .i_rready (m_rready),
      .o_rid    (m_rid),
      .o_rdata  (m_rdata),
      .o_rresp  (m_rresp),
      .o_rlast  (m_rlast),
      .o_ruser  (m_ruser)
  );

  gyb_axi_checker #(
      .WIDTH(M_ID_W + ADDR_W + 8 + 3 + 2 + USER_W),
      .NAME("master AW"),
      .DUT_VALID(1'b1)
  ) u_chk_m_aw (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_awvalid),
      .i_ready  (m_awready),
      .i_payload({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awuser})
  );

  gyb_axi_checker #(
      .WIDTH(M_DATA_W + M_STRB_W + 2),
      .NAME("master W"),
      .DUT_VALID(1'b1)
  ) u_chk_m_w (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_wvalid),
      .i_ready  (m_wready),
      .i_payload({m_wdata, m_wstrb, m_wlast, m_wuser})
  );

  gyb_axi_checker #(
      .WIDTH(M_ID_W + 2),
      .NAME("master B"),
      .DUT_READY(1'b1)
  ) u_chk_m_b (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_bvalid),
      .i_ready  (m_bready),
      .i_payload({m_bid, m_bresp})
  );

  gyb_axi_checker #(
      .WIDTH(M_ID_W + ADDR_W + 8 + 3 + 2 + USER_W),
      .NAME("master AR"),
      .DUT_VALID(1'b1)
  ) u_chk_m_ar (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_arvalid),
      .i_ready  (m_arready),
      .i_payload({m_arid, m_araddr, m_arlen, m_arsize, m_arburst, m_aruser})
  );

  gyb_axi_checker #(
      .WIDTH(M_ID_W + M_DATA_W + 2 + 1 + 1),
      .NAME("master R"),
      .DUT_READY(1'b1)
  ) u_chk_m_r (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (m_rvalid),
      .i_ready  (m_rready),
      .i_payload({m_rid, m_rdata, m_rresp, m_rlast, m_ruser})
  );

  // TESTS
  gyb_tb_tests u_tests (
      .i_clk  (clk),
      .o_rst_n(rst_n),
      .apb    (apb)
  );

`ifndef SYNTHESIS
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq_ce, irq_ue}))
  else tb_error("interrupt output unknown");
`endif
endmodule
