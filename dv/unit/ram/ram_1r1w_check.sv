// Random reads and writes of one gyb_ram_1r1w against an associative-array model.
module ram_1r1w_check #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 48,
    parameter int unsigned CYCLES = 20000
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_errors,
    output int unsigned o_checks
);

  localparam int unsigned ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic we;
  logic [ADDR_BITS-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic re;
  logic [ADDR_BITS-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  gyb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // MODEL
  logic [WIDTH-1:0] model_data [int unsigned];
  logic [WIDTH-1:0] model_known[int unsigned];

  function automatic logic [WIDTH-1:0] random_bits();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) begin
      value = (value << 32) | WIDTH'($urandom);
    end
    return value;
  endfunction

  // STIMULUS AND CHECK
  logic expect_valid;
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_known;
  logic [ADDR_BITS-1:0] expect_addr;

  initial begin
    int unsigned a;
    o_done = 1'b0;
    o_errors = 0;
    o_checks = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    expect_valid = 1'b0;
    expect_data = '0;
    expect_known = '0;
    expect_addr = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // drive
      we    = ($urandom_range(99) < 50);
      waddr = ADDR_BITS'($urandom_range(DEPTH - 1));
      wdata = random_bits();
      case ($urandom_range(
          3
      ))
        0: wmask = '1;
        1: wmask = '0;
        default: wmask = random_bits();
      endcase
      re    = ($urandom_range(99) < 70);
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_BITS'($urandom_range(DEPTH - 1));

      // check the previous read with the new inputs already driven
      #1;
      if (expect_valid && expect_known != '0) begin
        o_checks++;
        if (((rdata ^ expect_data) & expect_known) != '0) begin
          o_errors++;
          if (o_errors <= 10) begin
            $display("ERROR 1r1w %0dx%0d addr %0d read %h expected %h known %h", DEPTH, WIDTH,
                     expect_addr, rdata, expect_data, expect_known);
          end
        end
      end

      // a read returns the contents before the write on the same edge
      expect_valid = re;
      a = int'(raddr);
      expect_addr = raddr;
      expect_data = model_data.exists(a) ? model_data[a] : '0;
      expect_known = model_known.exists(a) ? model_known[a] : '0;
      if (we) begin
        a = int'(waddr);
        if (!model_data.exists(a)) begin
          model_data[a]  = '0;
          model_known[a] = '0;
        end
        model_data[a]  = (model_data[a] & ~wmask) | (wdata & wmask);
        model_known[a] = model_known[a] | wmask;
      end
      @(posedge i_clk);
      #1;
    end
    we = 1'b0;
    re = 1'b0;
    o_done = 1'b1;
  end

endmodule
