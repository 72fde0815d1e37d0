// Maintenance engine registers: commands, commit sweeps and retired ways.
class gyb_maint_regs;
  localparam bit [APB_ADDR_W-1:0] MAINT_CMD = 12'h300;
  localparam bit [APB_ADDR_W-1:0] MAINT_ADDR_LO = 12'h304;
  localparam bit [APB_ADDR_W-1:0] MAINT_ADDR_HI = 12'h308;
  localparam bit [APB_ADDR_W-1:0] MAINT_PART = 12'h30C;
  localparam bit [APB_ADDR_W-1:0] MAINT_WAY = 12'h310;
  localparam bit [APB_ADDR_W-1:0] MAINT_BANKS = 12'h314;
  localparam bit [APB_ADDR_W-1:0] MAINT_STATUS = 12'h318;
  localparam bit [APB_ADDR_W-1:0] MAINT_WB_COUNT = 12'h31C;
  localparam bit [APB_ADDR_W-1:0] RETIRED_BASE = 12'h320;

  // MAINT_CMD fields
  localparam int unsigned OP_CLEAN = 0;
  localparam int unsigned OP_INVAL = 1;
  localparam int unsigned OP_CLEANINV = 2;
  localparam int unsigned OP_RETIRE = 0;
  localparam int unsigned OP_RESTORE = 1;
  localparam int unsigned SCOPE_ADDR = 0;
  localparam int unsigned SCOPE_PART = 1;
  localparam int unsigned SCOPE_WAY = 2;
  localparam int unsigned SCOPE_RETIRE = 3;

  // MAINT_STATUS bits
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_ERROR = 2;
  localparam int unsigned ST_COMMIT = 3;

  gyb_reg_layer regs;
  int unsigned  done_limit   = 200_000;  // cycles a command may run
  int unsigned  last_cycles;

  function new(gyb_reg_layer reg_layer);
    regs = reg_layer;
  endfunction

  static function bit [APB_DATA_W-1:0] encode(int unsigned scope, int unsigned op);
    return APB_DATA_W'((scope << 2) | op);
  endfunction

  // Polls MAINT_STATUS until BUSY falls; returns the final status
  task wait_done(string what, output bit [APB_DATA_W-1:0] status, output bit ok);
    int unsigned start;
    start = cycle;
    ok = 1'b0;
    forever begin
      regs.read_ok(MAINT_STATUS, status);
      if (!status[ST_BUSY]) break;
      if (cycle - start > done_limit) begin
        tb_error($sformatf("%s: MAINT_STATUS still busy after %0d cycles", what, done_limit));
        return;
      end
    end
    last_cycles = cycle - start;
    if (!status[ST_DONE]) begin
      tb_error($sformatf("%s: MAINT_STATUS %08h shows neither BUSY nor DONE", what, status));
      return;
    end
    if (status[ST_ERROR]) tb_error($sformatf("%s: MAINT_STATUS %08h shows ERROR", what, status));
    ok = 1'b1;
  endtask

  // Writes the operands and the command, waits for the end and returns MAINT_WB_COUNT
  task command(int unsigned scope, int unsigned op, bit [ADDR_W-1:0] addr, int unsigned part,
               int unsigned way, bit [NUM_BANKS-1:0] banks, output int unsigned wb_count,
               output bit ok);
    bit [APB_DATA_W-1:0] status;
    bit [APB_DATA_W-1:0] data;
    string what;
    what = $sformatf(
        "MAINT_CMD scope %0d op %0d addr %010h part %0d way %0d banks %h",
        scope,
        op,
        addr,
        part,
        way,
        banks
    );
    wb_count = 0;
    regs.write_ok(MAINT_ADDR_LO, {addr[31:6], 6'd0}, ok);
    if (!ok) return;
    regs.write_ok(MAINT_ADDR_HI, 32'(addr[39:32]), ok);
    if (!ok) return;
    regs.write_ok(MAINT_PART, 32'(part), ok);
    if (!ok) return;
    regs.write_ok(MAINT_WAY, 32'(way), ok);
    if (!ok) return;
    regs.write_ok(MAINT_BANKS, 32'(banks), ok);
    if (!ok) return;
    regs.write_ok(MAINT_CMD, encode(scope, op), ok);
    if (!ok) return;
    wait_done(what, status, ok);
    if (!ok) return;
    if (status[ST_COMMIT]) begin
      tb_error($sformatf("%s: MAINT_STATUS %08h shows COMMIT", what, status));
      ok = 1'b0;
    end
    regs.read_ok(MAINT_WB_COUNT, data);
    wb_count = 32'(data[15:0]);
  endtask

  // COMMIT followed by its sweep; ok when it passed and the new table is active
  task commit(output bit ok, output int unsigned wb_count);
    bit [APB_DATA_W-1:0] status;
    bit [APB_DATA_W-1:0] data;
    wb_count = 0;
    regs.commit(ok, status);
    if (!ok) begin
      tb_error($sformatf("COMMIT refused with COMMIT_STATUS %08h", status));
      return;
    end
    wait_done("commit sweep", status, ok);
    if (!ok) return;
    if (!status[ST_COMMIT]) begin
      tb_error($sformatf("commit sweep ended with MAINT_STATUS %08h, COMMIT clear", status));
      ok = 1'b0;
    end
    regs.read_ok(MAINT_WB_COUNT, data);
    wb_count = 32'(data[15:0]);
  endtask

  task retired(int unsigned bank, output bit [NUM_WAYS-1:0] mask);
    bit [APB_DATA_W-1:0] data;
    regs.read_ok(RETIRED_BASE + APB_ADDR_W'(4 * bank), data);
    mask = data[NUM_WAYS-1:0];
  endtask

  // The active entry must read back as written in the shadow table
  task check_active(int unsigned p, bit pooled, bit [SET_W-1:0] base, int unsigned size,
                    bit [NUM_WAYS-1:0] ways);
    bit [APB_DATA_W-1:0] region;
    bit [APB_DATA_W-1:0] mask;
    regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * p), region);
    regs.read_ok(gyb_reg_layer::ACTIVE_BASE + APB_ADDR_W'(16 * p + 4), mask);
    if (region != {15'd0, pooled, 4'd0, 4'(size), base} || mask[15:0] != ways)
      tb_error($sformatf("active entry %0d reads %08h %08h after the sweep", p, region, mask));
  endtask
endclass
