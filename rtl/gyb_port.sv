// AXI4 slave port slice: burst split, bank request stream, read reorder and write data buffers.
module gyb_port
  import gyb_pkg::*;
  import gyb_port_pkg::*;
#(
    parameter int unsigned PORT_INDEX = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input cfg_t i_cfg,

    // AXI4 SLAVE
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [  S_ID_W-1:0] i_awid,
    input  logic [  ADDR_W-1:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic                i_awlock,
    input  logic [         3:0] i_awcache,
    input  logic [         2:0] i_awprot,
    input  logic [  USER_W-1:0] i_awuser,
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [S_DATA_W-1:0] i_wdata,
    input  logic [S_STRB_W-1:0] i_wstrb,
    input  logic                i_wlast,
    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [  S_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    output logic                o_buser,
    input  logic                i_arvalid,
    output logic                o_arready,
    input  logic [  S_ID_W-1:0] i_arid,
    input  logic [  ADDR_W-1:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic                i_arlock,
    input  logic [         3:0] i_arcache,
    input  logic [         2:0] i_arprot,
    input  logic [  USER_W-1:0] i_aruser,
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [  S_ID_W-1:0] o_rid,
    output logic [S_DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_ruser,

    // BANK REQUEST
    output logic      o_req_valid,
    output bank_t     o_req_bank,
    output port_req_t o_req,
    input  logic      i_req_grant,

    // RESULTS
    input logic                      i_rsp_valid,
    input port_rsp_t                 i_rsp,
    input logic      [NUM_BANKS-1:0] i_wake_valid,
    input wake_t     [NUM_BANKS-1:0] i_wake,
    input logic                      i_free_evt
);

  // Exclusive accesses are served as normal ones, and the cache and protection attributes
  // change nothing in this block.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_attr;
  assign unused_attr = ^{i_awlock, i_awcache, i_awprot, i_arlock, i_arcache, i_arprot};
  /* verilator lint_on UNUSEDSIGNAL */

  // READ SPLIT
  logic rd_line_valid;
  logic rd_line_ready;
  port_line_t rd_line;
  logic [SLOT_W-1:0] rd_slot;

  gyb_port_split u_rd_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_valid     (i_arvalid),
      .o_ready     (o_arready),
      .i_id        (i_arid),
      .i_addr      (i_araddr),
      .i_len       (i_arlen),
      .i_size      (i_arsize),
      .i_burst     (i_arburst),
      .i_user      (i_aruser),
      .o_line_valid(rd_line_valid),
      .i_line_ready(rd_line_ready),
      .o_line      (rd_line)
  );

  // READ BEFORE WRITE
  // Write lines enter the request stream when their data is in, and reads when they are split.
  // A write burst accepted while an older read burst is still being split therefore waits for
  // the end of that split, so no write line can pass a read accepted before it.
  // A write line whose last beat comes in the AR cycle of a read, or later while that read is
  // split, joins the stream after the read's last line.
  logic rd_split_end;
  logic rd_split_open;
  logic rd_accept;
  logic wr_after_rd_r;
  logic wr_line_take;

  assign rd_split_end  = rd_line_valid && rd_line_ready && rd_line.last;
  assign rd_split_open = rd_line_valid && !rd_split_end;
  assign rd_accept     = i_arvalid && o_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_after_rd_r <= 1'b0;
    end else if (i_awvalid && o_awready) begin
      wr_after_rd_r <= rd_line_valid && !rd_split_end;
    end else if (rd_split_end) begin
      wr_after_rd_r <= 1'b0;
    end
  end

  // WRITE SPLIT
  logic wr_line_valid;
  logic wr_line_ready;
  port_line_t wr_line;
  logic [WR_LINE_W-1:0] wr_handle;
  logic [WDB_W-1:0] wr_slot;

  assign wr_line_take = wr_line_ready && !wr_after_rd_r;

  gyb_port_split u_wr_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (i_enable),
      .i_valid     (i_awvalid),
      .o_ready     (o_awready),
      .i_id        (i_awid),
      .i_addr      (i_awaddr),
      .i_len       (i_awlen),
      .i_size      (i_awsize),
      .i_burst     (i_awburst),
      .i_user      (i_awuser),
      .o_line_valid(wr_line_valid),
      .i_line_ready(wr_line_take),
      .o_line      (wr_line)
  );

  // COMPLETIONS
  logic rd_done_valid;
  logic [SLOT_W-1:0] rd_done_slot;
  axi_resp_e rd_done_resp;
  logic rd_done_hit;
  line_t rd_done_data;
  logic [ROB_SLOTS-1:0] rd_err_vec;
  logic [ROB_SLOTS-1:0] rd_err_hit;
  logic wr_done_valid;
  logic [WR_LINE_W-1:0] wr_done_handle;
  axi_resp_e wr_done_resp;
  logic wr_done_hit;
  logic wr_miss_valid;
  logic [WR_LINE_W-1:0] wr_miss_handle;
  logic [WR_LINES-1:0] wr_err_vec;
  logic [WR_LINES-1:0] wr_err_hit;
  logic data_done_valid;
  logic [WR_LINE_W-1:0] data_done_handle;
  logic wdb_re;
  logic [WDB_W-1:0] wdb_slot;
  line_t wdb_data;
  strb_t wdb_strb;

  // READ BUFFER
  gyb_port_rd u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line_valid(rd_line_valid),
      .i_line      (rd_line),
      .o_line_ready(rd_line_ready),
      .o_line_slot (rd_slot),
      .i_done_valid(rd_done_valid),
      .i_done_slot (rd_done_slot),
      .i_done_resp (rd_done_resp),
      .i_done_hit  (rd_done_hit),
      .i_done_data (rd_done_data),
      .i_err_vec   (rd_err_vec),
      .i_err_hit   (rd_err_hit),
      .o_rvalid    (o_rvalid),
      .i_rready    (i_rready),
      .o_rid       (o_rid),
      .o_rdata     (o_rdata),
      .o_rresp     (o_rresp),
      .o_rlast     (o_rlast),
      .o_ruser     (o_ruser)
  );

  // WRITE BUFFER
  gyb_port_wr u_wr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enable          (i_enable),
      .i_line_valid      (wr_line_valid && !wr_after_rd_r),
      .i_line            (wr_line),
      .o_line_ready      (wr_line_ready),
      .o_line_handle     (wr_handle),
      .o_line_slot       (wr_slot),
      .i_wvalid          (i_wvalid),
      .o_wready          (o_wready),
      .i_wdata           (i_wdata),
      .i_wstrb           (i_wstrb),
      .i_wlast           (i_wlast),
      .o_data_done_valid (data_done_valid),
      .o_data_done_handle(data_done_handle),
      .i_wdb_re          (wdb_re),
      .i_wdb_slot        (wdb_slot),
      .o_wdb_data        (wdb_data),
      .o_wdb_strb        (wdb_strb),
      .i_done_valid      (wr_done_valid),
      .i_done_handle     (wr_done_handle),
      .i_done_resp       (wr_done_resp),
      .i_done_hit        (wr_done_hit),
      .i_miss_valid      (wr_miss_valid),
      .i_miss_handle     (wr_miss_handle),
      .i_err_vec         (wr_err_vec),
      .i_err_hit         (wr_err_hit),
      .o_bvalid          (o_bvalid),
      .i_bready          (i_bready),
      .o_bid             (o_bid),
      .o_bresp           (o_bresp),
      .o_buser           (o_buser)
  );

  // REQUEST TABLE
  logic rd_alloc;
  logic wr_alloc;

  assign rd_alloc = rd_line_valid && rd_line_ready && !rd_line.err;
  assign wr_alloc = wr_line_valid && wr_line_take && !wr_line.err;

  gyb_port_issue #(
      .PORT_INDEX(PORT_INDEX)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cfg             (i_cfg),
      .i_rd_alloc_valid  (rd_alloc),
      .i_rd_alloc_slot   (rd_slot),
      .i_rd_alloc_addr   (rd_line.addr),
      .i_rd_alloc_part   (rd_line.part),
      .i_wr_alloc_valid  (wr_alloc),
      .i_wr_alloc_handle (wr_handle),
      .i_wr_alloc_slot   (wr_slot),
      .i_wr_alloc_addr   (wr_line.addr),
      .i_wr_alloc_part   (wr_line.part),
      .i_data_done_valid (data_done_valid),
      .i_data_done_handle(data_done_handle),
      .i_rd_open         (rd_split_open),
      .i_rd_accept       (rd_accept),
      .o_req_valid       (o_req_valid),
      .o_req_bank        (o_req_bank),
      .o_req             (o_req),
      .i_req_grant       (i_req_grant),
      .o_wdb_re          (wdb_re),
      .o_wdb_slot        (wdb_slot),
      .i_wdb_data        (wdb_data),
      .i_wdb_strb        (wdb_strb),
      .i_rsp_valid       (i_rsp_valid),
      .i_rsp             (i_rsp),
      .i_wake_valid      (i_wake_valid),
      .i_wake            (i_wake),
      .i_free_evt        (i_free_evt),
      .o_rd_done_valid   (rd_done_valid),
      .o_rd_done_slot    (rd_done_slot),
      .o_rd_done_resp    (rd_done_resp),
      .o_rd_done_hit     (rd_done_hit),
      .o_rd_done_data    (rd_done_data),
      .o_rd_err_vec      (rd_err_vec),
      .o_rd_err_hit      (rd_err_hit),
      .o_wr_done_valid   (wr_done_valid),
      .o_wr_done_handle  (wr_done_handle),
      .o_wr_done_resp    (wr_done_resp),
      .o_wr_done_hit     (wr_done_hit),
      .o_wr_miss_valid   (wr_miss_valid),
      .o_wr_miss_handle  (wr_miss_handle),
      .o_wr_err_vec      (wr_err_vec),
      .o_wr_err_hit      (wr_err_hit)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_req_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> !o_req_valid);
  a_write_split_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_after_rd_r |-> rd_line_valid);
  a_no_transfer_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enable |-> !o_awready && !o_arready && !o_wready);
`endif

endmodule
