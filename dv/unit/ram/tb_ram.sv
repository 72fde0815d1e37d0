// RAM wrappers in flops and on macros against associative-array models.
module tb_ram;

  localparam int unsigned NUM_CHECKS = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic [NUM_CHECKS-1:0] done;
  int unsigned errors[NUM_CHECKS];
  int unsigned checks[NUM_CHECKS];

  // INSTANCES
  // Flops: 16x48 and 8x4x32. Macros: 256x48 (two tile rows), 200x70 (padded rows and columns),
  // 4096x4x39 (two tile rows) and 2500x3x32 (padded words).
  ram_1r1w_check #(
      .DEPTH(16),
      .WIDTH(48)
  ) u_1r1w_flops (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );
  ram_1r1w_check #(
      .DEPTH(256),
      .WIDTH(48)
  ) u_1r1w_macro (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );
  ram_1r1w_check #(
      .DEPTH(200),
      .WIDTH(70)
  ) u_1r1w_macro_padded (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );
  ram_1rw_check #(
      .DEPTH (8),
      .WORDS (4),
      .WORD_W(32)
  ) u_1rw_flops (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );
  ram_1rw_check #(
      .DEPTH (4096),
      .WORDS (4),
      .WORD_W(39)
  ) u_1rw_macro (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4]),
      .o_checks(checks[4])
  );
  ram_1rw_check #(
      .DEPTH (2500),
      .WORDS (3),
      .WORD_W(32)
  ) u_1rw_macro_padded (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5]),
      .o_checks(checks[5])
  );

  // RESULT
  int unsigned cycles = 0;
  int unsigned total_errors;
  int unsigned total_checks;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL tb_ram: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    wait (&done);
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < NUM_CHECKS; i++) begin
      $display("instance %0d: %0d reads checked, %0d errors", i, checks[i], errors[i]);
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] == 0) total_errors++;
    end
    if (total_errors == 0) begin
      $display("PASS tb_ram: %0d reads checked", total_checks);
      $finish;
    end else begin
      $display("FAIL tb_ram: %0d errors", total_errors);
      $fatal(1, "tb_ram failed");
    end
  end

endmodule
