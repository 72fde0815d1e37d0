// Result crossbar against per bank and port reference queues.
module tb_xbar;
  import gyb_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned WATCHDOG_CYCLES = 50_000;
  localparam int unsigned SKIP_LIMIT = NUM_BANKS - 1;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_n;
  logic [NUM_BANKS-1:0] rsp_valid;
  bank_rsp_t [NUM_BANKS-1:0] rsp;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] pop;
  logic [NUM_PORTS-1:0] port_valid;
  bank_rsp_t [NUM_PORTS-1:0] port_rsp;
  logic [NUM_PORTS-1:0] port_ready;

  gyb_rsp_xbar u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rsp_valid (rsp_valid),
      .i_rsp       (rsp),
      .o_pop       (pop),
      .o_port_valid(port_valid),
      .o_port_rsp  (port_rsp),
      .i_port_ready(port_ready)
  );

  // REFERENCE QUEUES
  bank_rsp_t expected[NUM_BANKS][NUM_PORTS][$];
  int unsigned reserved[NUM_BANKS][NUM_PORTS];  // records pushed and not yet popped
  int unsigned skipped[NUM_BANKS][NUM_PORTS];  // takes of other banks while this one waits
  int unsigned errors = 0;
  int unsigned delivered = 0;
  int unsigned pushed = 0;
  int unsigned wakes = 0;
  int unsigned cycle = 0;
  logic [NUM_PORTS-1:0] last_valid;
  logic [NUM_PORTS-1:0] last_ready;
  bank_rsp_t [NUM_PORTS-1:0] last_rsp;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic bank_rsp_t random_rsp(int unsigned serial);
    bank_rsp_t r;
    for (int i = 0; i < $bits(bank_rsp_t) / 32 + 1; i++) begin
      r = (r << 32) | bank_rsp_t'($urandom);
    end
    r.wake = ($urandom_range(99) < 20);
    r.data[31:0] = serial;
    return r;
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_xbar: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned serial;
    int unsigned ready_pct;
    int unsigned push_pct;
    int unsigned takes;
    bit room;
    bank_rsp_t r;
    logic [NUM_BANKS-1:0][NUM_PORTS-1:0] pushed_now;
    void'($urandom(32'd5));
    rst_n = 1'b0;
    rsp_valid = '0;
    rsp = '0;
    port_ready = '0;
    last_valid = '0;
    last_ready = '0;
    last_rsp = '0;
    serial = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        reserved[b][p] = 0;
        skipped[b][p]  = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned c = 0; c < CYCLES + DRAIN_CYCLES; c++) begin
      @(negedge clk);
      cycle++;
      ready_pct = (c % 5000 < 2500) ? 100 : 40;
      push_pct  = (c < CYCLES) ? 70 : 0;

      // offers hold while not taken
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (last_valid[p] && !last_ready[p]) begin
          if (!port_valid[p] || port_rsp[p] != last_rsp[p])
            fail($sformatf("port %0d offer changed", p));
        end
      end

      // banks push only into reserved room, as the arbiter does
      pushed_now = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rsp_valid[b] = 1'b0;
        if ($urandom_range(99) < push_pct) begin
          r = random_rsp(serial);
          r.port = port_t'($urandom);
          room = 1'b1;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if ((r.wake || r.port == port_t'(p)) && reserved[b][p] >= RSPQ_DEPTH) room = 1'b0;
          end
          if (room) begin
            rsp_valid[b] = 1'b1;
            rsp[b] = r;
            serial++;
            pushed++;
            if (r.wake) wakes++;
            for (int p = 0; p < NUM_PORTS; p++) begin
              if (r.wake || r.port == port_t'(p)) begin
                expected[b][p].push_back(r);
                reserved[b][p]++;
                pushed_now[b][p] = 1'b1;
              end
            end
          end
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) port_ready[p] = ($urandom_range(99) < ready_pct);
      #1;

      // takes: one record per port, in order per bank, popped exactly once
      for (int p = 0; p < NUM_PORTS; p++) begin
        takes = 0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (pop[b][p]) begin
            takes++;
            if (!(port_valid[p] && port_ready[p]))
              fail($sformatf("pop %0d/%0d without a take", b, p));
            if (expected[b][p].size() == 0) begin
              fail($sformatf("pop %0d/%0d of an empty queue", b, p));
            end else begin
              if (port_rsp[p] != expected[b][p][0]) begin
                fail($sformatf(
                     "port %0d from bank %0d: serial %0d, expected %0d",
                     p,
                     b,
                     port_rsp[p].data[31:0],
                     expected[b][p][0].data[31:0]
                     ));
              end
              void'(expected[b][p].pop_front());
              reserved[b][p]--;
              delivered++;
            end
          end
        end
        if (takes > 1) fail($sformatf("port %0d took %0d records", p, takes));
        if (port_valid[p] && port_ready[p] && takes == 0)
          fail($sformatf("port %0d take without pop", p));
        // a record queued before this cycle is offered
        if (!port_valid[p]) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (expected[b][p].size() > int'(pushed_now[b][p])) begin
              fail($sformatf("port %0d idle while bank %0d holds records", p, b));
            end
          end
        end

        // round robin: a waiting bank is passed over at most three times
        if (takes == 1) begin
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (pop[b][p]) skipped[b][p] = 0;
            else if (expected[b][p].size() != 0) begin
              skipped[b][p]++;
              if (skipped[b][p] > SKIP_LIMIT) begin
                fail($sformatf("port %0d passed over bank %0d %0d times", p, b, skipped[b][p]));
              end
            end
          end
        end
        last_valid[p] = port_valid[p];
        last_ready[p] = port_ready[p];
        last_rsp[p]   = port_rsp[p];
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (expected[b][p].size() != 0)
          fail($sformatf("%0d records left in %0d/%0d", expected[b][p].size(), b, p));
      end
    end
    $display("%0d records pushed (%0d wakes), %0d deliveries", pushed, wakes, delivered);
    if (errors == 0 && delivered > 0 && wakes > 0) begin
      $display("PASS tb_xbar: %0d cycles", cycle);
      $finish;
    end else begin
      $display("FAIL tb_xbar: %0d errors", errors);
      $fatal(1, "tb_xbar failed");
    end
  end

endmodule
