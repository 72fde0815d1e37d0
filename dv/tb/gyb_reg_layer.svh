// Register access by name, from the register map.
class gyb_reg_layer;
  localparam bit [APB_ADDR_W-1:0] ID = 12'h000;
  localparam bit [APB_ADDR_W-1:0] VERSION = 12'h004;
  localparam bit [APB_ADDR_W-1:0] STATUS = 12'h008;
  localparam bit [APB_ADDR_W-1:0] CMD = 12'h010;
  localparam bit [APB_ADDR_W-1:0] RD_TIMEOUT = 12'h014;
  localparam bit [APB_ADDR_W-1:0] WR_TIMEOUT = 12'h018;
  localparam bit [APB_ADDR_W-1:0] POOL_ID = 12'h020;
  localparam bit [APB_ADDR_W-1:0] POOL_ID_ACT = 12'h024;
  localparam bit [APB_ADDR_W-1:0] COMMIT = 12'h028;
  localparam bit [APB_ADDR_W-1:0] COMMIT_STATUS = 12'h02C;
  localparam bit [APB_ADDR_W-1:0] MSHR_BUSY = 12'h030;
  localparam bit [APB_ADDR_W-1:0] MSHR_UNUSABLE = 12'h034;
  localparam bit [APB_ADDR_W-1:0] RD_TIMEOUT_CNT = 12'h040;
  localparam bit [APB_ADDR_W-1:0] RD_ERROR_CNT = 12'h044;
  localparam bit [APB_ADDR_W-1:0] WR_TIMEOUT_CNT = 12'h048;
  localparam bit [APB_ADDR_W-1:0] WR_ERROR_CNT = 12'h04C;
  localparam bit [APB_ADDR_W-1:0] HOLD_STATUS = 12'h450;
  localparam bit [APB_ADDR_W-1:0] SHADOW_BASE = 12'h100;
  localparam bit [APB_ADDR_W-1:0] ACTIVE_BASE = 12'h180;
  localparam bit [APB_ADDR_W-1:0] STATS_BASE = 12'h200;
  localparam bit [APB_ADDR_W-1:0] IRQ_STATUS = 12'h400;
  localparam bit [APB_ADDR_W-1:0] IRQ_ENABLE = 12'h404;

  localparam int unsigned ID_VALUE = 32'h4759_4C32;
  localparam int unsigned VERSION_VALUE = 32'h0001_0000;

  // CMD bits
  localparam int unsigned RELEASE_RD_ORPHANS = 0;
  localparam int unsigned RELEASE_WR_HOLDS = 1;
  localparam int unsigned CLEAR_STATS = 2;
  localparam int unsigned CLEAR_EVENTS = 3;

  gyb_apb_host host;

  function new(gyb_apb_host apb_host);
    host = apb_host;
  endfunction

  task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, output bit slverr);
    host.write(addr, data, slverr);
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data, output bit slverr);
    host.read(addr, data, slverr);
  endtask

  // Write that must be accepted
  task write_ok(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, output bit ok);
    bit slverr;
    host.write(addr, data, slverr);
    ok = !slverr;
    if (slverr) tb_error($sformatf("APB write of %08h to %03h answered PSLVERR", data, addr));
  endtask

  task read_ok(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
    bit slverr;
    host.read(addr, data, slverr);
    if (slverr) tb_error($sformatf("APB read of %03h answered PSLVERR", addr));
  endtask

  // PARTITION TABLE
  task set_partition(int unsigned p, bit pooled, bit [SET_W-1:0] base, int unsigned size,
                     bit [NUM_WAYS-1:0] way_mask, int unsigned mshr_rsv, int unsigned wb_rsv,
                     output bit ok);
    bit [APB_ADDR_W-1:0] entry;
    entry = SHADOW_BASE + APB_ADDR_W'(16 * p);
    write_ok(entry, {15'd0, pooled, 4'd0, 4'(size), base}, ok);
    if (!ok) return;
    write_ok(entry + 4, {16'd0, way_mask}, ok);
    if (!ok) return;
    write_ok(entry + 8, {20'd0, 4'(wb_rsv), 3'd0, 5'(mshr_rsv)}, ok);
  endtask

  task set_regulator(int unsigned p, int unsigned rate, int unsigned burst, int unsigned minimum,
                     output bit ok);
    write_ok(SHADOW_BASE + APB_ADDR_W'(16 * p + 12), {8'd0, 8'(minimum), 8'(burst), 8'(rate)}, ok);
  endtask

  task set_pool(int unsigned p, output bit ok);
    write_ok(POOL_ID, 32'(p), ok);
  endtask

  // Returns the COMMIT_STATUS word; ok when the commit passed
  task commit(output bit ok, output bit [APB_DATA_W-1:0] status);
    bit slverr;
    host.write(COMMIT, 32'd1, slverr);
    read_ok(COMMIT_STATUS, status);
    ok = !slverr && status[0];
    if (slverr == status[0])
      tb_error($sformatf("COMMIT answered PSLVERR %0d with COMMIT_STATUS %08h", slverr, status));
  endtask

  task set_timeouts(int unsigned rd_cycles, int unsigned wr_cycles, output bit ok);
    write_ok(RD_TIMEOUT, rd_cycles, ok);
    if (!ok) return;
    write_ok(WR_TIMEOUT, wr_cycles, ok);
  endtask

  task command(int unsigned bit_index, output bit ok);
    write_ok(CMD, 32'd1 << bit_index, ok);
  endtask

  // 48-bit counter, low word first
  task read_counter(int unsigned p, int unsigned which, output longint unsigned value);
    bit [APB_DATA_W-1:0] lo;
    bit [APB_DATA_W-1:0] hi;
    bit [APB_ADDR_W-1:0] a;
    a = STATS_BASE + APB_ADDR_W'(32 * p + 8 * which);
    read_ok(a, lo);
    read_ok(a + 4, hi);
    value = 64'({16'(hi), lo});
  endtask
endclass
