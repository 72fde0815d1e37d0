// Result crossbar: per bank and port result queues, one record per port per cycle.
module gyb_rsp_xbar
  import gyb_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic      [NUM_BANKS-1:0]                i_rsp_valid,
    input  bank_rsp_t [NUM_BANKS-1:0]                i_rsp,
    output logic      [NUM_BANKS-1:0][NUM_PORTS-1:0] o_pop,
    output logic      [NUM_PORTS-1:0]                o_port_valid,
    output bank_rsp_t [NUM_PORTS-1:0]                o_port_rsp,
    input  logic      [NUM_PORTS-1:0]                i_port_ready
);

  localparam int unsigned RSP_W = $bits(bank_rsp_t);
  localparam int unsigned COUNT_W = $clog2(RSPQ_DEPTH + 1);

  // RESULT QUEUES
  // A wake goes to every port of its bank, other records only to their own port.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] push;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] empty;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] full;
  bank_rsp_t [NUM_BANKS-1:0][NUM_PORTS-1:0] head;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0][COUNT_W-1:0] count;  // occupancy, not needed here
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign push[b][p] = i_rsp_valid[b] && (i_rsp[b].wake || (i_rsp[b].port == port_t'(p)));

      gyb_fifo #(
          .WIDTH(RSP_W),
          .DEPTH(RSPQ_DEPTH)
      ) u_queue (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (push[b][p]),
          .i_data (i_rsp[b]),
          .i_pop  (o_pop[b][p]),
          .o_data (head[b][p]),
          .o_empty(empty[b][p]),
          .o_full (full[b][p]),
          .o_count(count[b][p])
      );
    end
  end

  // PORT SELECTION
  // The chosen bank is held until the port takes the record, so the offer stays stable.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sel
    logic [NUM_BANKS-1:0] ready_banks;
    logic [NUM_BANKS-1:0] grant;
    logic [BANK_W-1:0] grant_idx;
    logic take;

    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ready_banks[b] = !empty[b][p];
      end
    end

    gyb_rr_arb #(
        .N   (NUM_BANKS),
        .HOLD(1'b1)
    ) u_bank_rr (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (ready_banks),
        .i_take     (take),
        .o_valid    (o_port_valid[p]),
        .o_grant    (grant),
        .o_grant_idx(grant_idx)
    );

    assign take          = o_port_valid[p] && i_port_ready[p];
    assign o_port_rsp[p] = head[grant_idx][p];

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pop
      assign o_pop[b][p] = take && grant[b];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_checks
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
      a_room_reserved :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) push[b][p] |-> !full[b][p]);
    end
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    a_offer_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_port_valid[p] && !i_port_ready[p] |=> o_port_valid[p] && $stable(
        o_port_rsp[p]
    ));
  end
`endif

endmodule
