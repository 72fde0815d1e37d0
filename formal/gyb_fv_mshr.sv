// MSHR line uniqueness at a reduced entry count, against free banks, buffer, regulator and DRAM.
module gyb_fv_mshr
  import gyb_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input logic                             i_clk,
    // FREE INPUTS
    input cfg_t                             i_cfg,
    input cfg_cmd_t                         i_cmd,
    input logic        [     NUM_BANKS-1:0] i_alloc_valid,
    input alloc_req_t  [     NUM_BANKS-1:0] i_alloc,
    input logic        [        NUM_WB-1:0] i_wb_free,
    input logic        [     NUM_BANKS-1:0] i_mshr_free_valid,
    input mshr_idx_t   [     NUM_BANKS-1:0] i_mshr_free_idx,
    input logic        [     NUM_BANKS-1:0] i_fill_take,
    input fwd_ans_e    [WB_QUERY_PORTS-1:0] i_fwd_ans,
    input logic                             i_fwd_valid,
    input fwd_line_t                        i_fwd,
    input logic                             i_wb_done,
    input lost_tab_t   [     NUM_BANKS-1:0] i_lost,
    input logic        [     NUM_PARTS-1:0] i_rd_ready,
    input logic                             i_rbeat_valid,
    input dram_rbeat_t                      i_rbeat
);

  // RESET
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // DEVICE
  logic          [     NUM_BANKS-1:0] ans_valid;
  alloc_ans_t    [     NUM_BANKS-1:0] ans;
  logic          [     NUM_BANKS-1:0] wb_open_valid;
  wb_open_t      [     NUM_BANKS-1:0] wb_open;
  logic          [     NUM_BANKS-1:0] fill_valid;
  fill_op_t      [     NUM_BANKS-1:0] fill;
  logic          [     NUM_PORTS-1:0] fill_ports;
  logic          [WB_QUERY_PORTS-1:0] fwdq_valid;
  fwd_query_t    [WB_QUERY_PORTS-1:0] fwdq;
  logic          [     NUM_PARTS-1:0] rd_valid;
  dram_rd_t      [     NUM_PARTS-1:0] rd;
  logic                               free_evt;
  logic          [      NUM_MSHR-1:0] busy;
  logic          [      NUM_MSHR-1:0] unusable;
  logic                               rd_timeout_evt;
  logic                               rd_error_evt;
  dram_err_evt_t                      err;
  logic          [     NUM_BANKS-1:0] alloc_valid;

  // The arbiter grants only an offered fill, and a bank asks only for lines of its own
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
      .o_fill_valid     (fill_valid),
      .o_fill           (fill),
      .o_fill_ports     (fill_ports),
      .i_fill_ready     (fill_valid & i_fill_take),
      .o_fwdq_valid     (fwdq_valid),
      .o_fwdq           (fwdq),
      .i_fwd_ans        (i_fwd_ans),
      .i_fwd_valid      (i_fwd_valid),
      .i_fwd            (i_fwd),
      .i_wb_done        (i_wb_done),
      .i_lost           (i_lost),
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

  // PROPERTY
  // At most one busy MSHR per line address: timeouts, late responses, the release at the
  // fill's B2 and a grant in that cycle all run against free inputs.
  logic line_dup;

  always_comb begin
    line_dup = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (busy[i] && busy[j] && u_dut.addr_now[i] == u_dut.addr_now[j]) line_dup = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      p_line_unique : assert (!line_dup);
    end
  end

  // NON-VACUITY
  // Two live lines at once, an entry granted again in its release cycle, and a timeout
  logic reuse;

  always_comb begin
    reuse = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_dut.alloc_we[b] && u_dut.freeing[u_dut.grant_mshr[b]]) reuse = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_two_lines : cover ($countones(busy) >= 2);
      c_reuse : cover (reuse);
      c_timeout : cover (u_dut.timeout_valid);
    end
  end

endmodule
