// Error unit registers: injection, error log, counters and lost-line records.

localparam bit [APB_ADDR_W-1:0] ERR_SCRUB_INTERVAL = 12'h408;
localparam bit [APB_ADDR_W-1:0] ERR_CE_COUNT = 12'h40C;
localparam bit [APB_ADDR_W-1:0] ERR_UE_COUNT = 12'h410;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_STATUS = 12'h414;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_POP = 12'h418;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_HEAD0 = 12'h41C;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_ADDR_LO = 12'h420;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_ADDR_HI = 12'h424;
localparam bit [APB_ADDR_W-1:0] ERR_LOG_SYNDROME = 12'h428;
localparam bit [APB_ADDR_W-1:0] ERR_INJ_LOC = 12'h430;
localparam bit [APB_ADDR_W-1:0] ERR_INJ_FLIP_LO = 12'h434;
localparam bit [APB_ADDR_W-1:0] ERR_INJ_FLIP_HI = 12'h438;
localparam bit [APB_ADDR_W-1:0] ERR_INJ_CMD = 12'h43C;
localparam bit [APB_ADDR_W-1:0] ERR_RETIRE_THRESH = 12'h440;
localparam bit [APB_ADDR_W-1:0] ERR_LOST_CLEAR = 12'h444;
localparam bit [APB_ADDR_W-1:0] ERR_LOST_STATUS = 12'h448;
localparam bit [APB_ADDR_W-1:0] ERR_LOST_EXACT_STATUS = 12'h44C;
localparam bit [APB_ADDR_W-1:0] ERR_LOST_REC = 12'h480;
localparam bit [APB_ADDR_W-1:0] ERR_CORR_COUNT = 12'h500;

// LOG_HEAD0 [19]: the partition and the address bits above the index are not known
localparam int unsigned LOG_PART_UNKNOWN = 19;

localparam int unsigned IRQ_CE = 0;
localparam int unsigned IRQ_UE = 1;

// One popped log entry
typedef struct {
  int unsigned kind;
  int unsigned bank;
  int unsigned way;
  int unsigned word;
  int unsigned part;
  bit part_unknown;
  int unsigned set;
  bit [ADDR_W-1:0] addr;
  bit [TAG_CHK_W-1:0] syndrome;
  int unsigned seen_at;
} err_entry_t;

err_entry_t err_entries[$];  // every entry popped since the test began
int unsigned err_ce_entries;
int unsigned err_ue_entries;

function automatic bit err_is_ce(int unsigned kind);
  return kind == ERR_TAG_CE || kind == ERR_DATA_CE;
endfunction

function automatic string err_kind_name(int unsigned kind);
  err_kind_e k;
  k = err_kind_e'(kind);
  return k.name();
endfunction

function automatic string err_unknown_text(bit part_unknown);
  if (part_unknown) return " (unknown)";
  return "";
endfunction

function automatic string err_entry_text(err_entry_t e);
  return $sformatf(
      "%s bank %0d set %02h way %0d word %0d part %0d%s addr %010h syndrome %02h",
      err_kind_name(
          e.kind
      ),
      e.bank,
      e.set,
      e.way,
      e.word,
      e.part,
      err_unknown_text(e.part_unknown),
      e.addr,
      e.syndrome
  );
endfunction

task automatic err_read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
  regs.read_ok(addr, data);
endtask

task automatic err_write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, output bit ok);
  regs.write_ok(addr, data, ok);
endtask

// Register that must read a value the test knows
task automatic err_expect_reg(string what, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] want);
  bit [APB_DATA_W-1:0] data;
  err_read(addr, data);
  if (data != want)
    tb_error($sformatf("%s: register %03h reads %08h, expected %08h", what, addr, data, want));
endtask

// Flips the given bits of one tag or data codeword and waits for the injection to finish
task automatic err_inject(int unsigned bank, int unsigned set, int unsigned way, int unsigned word,
                          bit target_tag, bit [TAG_CW_W-1:0] flip, output bit ok);
  bit [APB_DATA_W-1:0] data;
  int unsigned polls;
  err_write(ERR_INJ_LOC, {7'd0, target_tag, 8'(set), 4'(word), 4'(way), 6'd0, 2'(bank)}, ok);
  if (!ok) return;
  err_write(ERR_INJ_FLIP_LO, flip[31:0], ok);
  if (!ok) return;
  err_write(ERR_INJ_FLIP_HI, 32'(flip[TAG_CW_W-1:32]), ok);
  if (!ok) return;
  err_write(ERR_INJ_CMD, 32'd1, ok);
  if (!ok) return;
  polls = 0;
  do begin
    err_read(ERR_INJ_CMD, data);
    polls++;
    if (polls > 200) begin
      tb_error("INJ_CMD still busy after 200 polls");
      ok = 1'b0;
      return;
    end
  end while (data[0]);
endtask

// Address bits of an unreadable-tag event (specification, Errors, Where errors are found)
localparam bit [ADDR_W-1:0] TAG_UE_POOL_BITS = 40'h00_0000_ffc0;
localparam bit [ADDR_W-1:0] TAG_UE_BANK_BITS = 40'h00_0000_00c0;

function automatic bit err_tag_unreadable(int unsigned kind);
  return kind == ERR_TAG_UE || kind == ERR_TAG_LOST;
endfunction

// Pops every entry the log holds; full also reads the address high word and the syndrome
task automatic err_drain(bit full, output int unsigned popped);
  bit [APB_DATA_W-1:0] status;
  bit [APB_DATA_W-1:0] head;
  bit [APB_DATA_W-1:0] lo;
  bit [APB_DATA_W-1:0] hi;
  bit [APB_DATA_W-1:0] syndrome;
  bit ok;
  err_entry_t e;
  popped = 0;
  err_read(ERR_LOG_STATUS, status);
  /*verilator unroll_disable*/ for (int unsigned n = 0; n < int'(status[3:0]); n++) begin
    err_read(ERR_LOG_HEAD0, head);
    err_read(ERR_LOG_ADDR_LO, lo);
    hi = '0;
    syndrome = '0;
    if (full) begin
      err_read(ERR_LOG_ADDR_HI, hi);
      err_read(ERR_LOG_SYNDROME, syndrome);
    end
    err_write(ERR_LOG_POP, 32'd0, ok);
    e.kind = head[3:0];
    e.bank = head[5:4];
    e.way = head[11:8];
    e.word = head[15:12];
    e.part = head[18:16];
    e.part_unknown = head[LOG_PART_UNKNOWN];
    e.set = head[31:24];
    e.addr = {hi[7:0], lo};
    e.syndrome = syndrome[TAG_CHK_W-1:0];
    e.seen_at = cycle;
    if (e.kind == ERR_NONE) tb_error("LOG_HEAD0 reads kind 0 while LOG_STATUS counts entries");
    // Only an unreadable tag leaves its partition unknown, and then PART and every address bit
    // but the bank's read 0
    if (e.part_unknown && (!err_tag_unreadable(e.kind) || e.part != 0 ||
                           (e.addr & ~TAG_UE_BANK_BITS) != '0))
      tb_error($sformatf("log entry %s has PART_UNKNOWN set", err_entry_text(e)));
    if (e.addr[OFFSET_W-1:0] != '0)
      tb_error($sformatf("log address %010h is not line aligned", e.addr));
    if (err_is_ce(e.kind)) err_ce_entries++;
    else err_ue_entries++;
    err_entries.push_back(e);
    popped++;
  end
endtask

// Index of the first entry from 'from' on with this kind and place, -1 when none
function automatic int err_find(int unsigned from, int unsigned kind, int unsigned bank,
                                int unsigned set, int unsigned way, int word = -1);
  /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++) begin
    if (err_entries[i].kind != kind || err_entries[i].bank != bank) continue;
    if (err_entries[i].set != set || err_entries[i].way != way) continue;
    if (word >= 0 && err_entries[i].word != word) continue;
    return int'(i);
  end
  return -1;
endfunction

function automatic int err_find_addr(int unsigned from, int unsigned kind, bit [ADDR_W-1:0] addr);
  /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++)
  if (err_entries[i].kind == kind && err_entries[i].addr == addr) return int'(i);
  return -1;
endfunction

// Drains the log and requires exactly the listed kinds at one place, in order. An unreadable
// tag found by a line request in its own domain (pool of all sets here) names the partition and
// the bank and index bits.
task automatic err_expect_log(string what, int unsigned kinds[$], int unsigned bank,
                              int unsigned set, int unsigned way, int word, bit [ADDR_W-1:0] addr,
                              int unsigned part, output err_entry_t got[$]);
  err_expect_log_in(what, kinds, bank, set, way, word, addr, part, 8'hFF, 1'b0, got);
endtask

// The same, for an unreadable tag found in a domain of index mask m, or with its partition
// unknown (found by an internal op or outside the lookup's domain)
task automatic err_expect_log_in(string what, int unsigned kinds[$], int unsigned bank,
                                 int unsigned set, int unsigned way, int word,
                                 bit [ADDR_W-1:0] addr, int unsigned part, bit [SET_W-1:0] m,
                                 bit part_unknown, output err_entry_t got[$]);
  int unsigned from;
  int unsigned popped;
  err_entry_t  e;
  bit [ADDR_W-1:0] known_bits;
  known_bits = part_unknown ? TAG_UE_BANK_BITS : (TAG_UE_BANK_BITS | {24'd0, m, 8'd0});
  got.delete();
  from = err_entries.size();
  err_drain(1'b1, popped);
  if (popped != kinds.size()) begin
    tb_error($sformatf("%s: %0d log entries, expected %0d", what, popped, kinds.size()));
    /*verilator unroll_disable*/ for (int unsigned i = from; i < err_entries.size(); i++)
    tb_info($sformatf("  entry %s", err_entry_text(err_entries[i])));
  end
  /*verilator unroll_disable*/ for (int unsigned i = 0; i < popped && i < kinds.size(); i++) begin
    bit tag_unreadable;
    bit unknown_want;
    int unsigned part_want;
    bit [ADDR_W-1:0] addr_want;
    e = err_entries[from+i];
    tag_unreadable = err_tag_unreadable(kinds[i]);
    unknown_want = tag_unreadable && part_unknown;
    part_want = unknown_want ? 0 : part;
    addr_want = tag_unreadable ? (addr & known_bits) : addr;
    got.push_back(e);
    if (e.kind != kinds[i] || e.bank != bank || e.set != set || e.way != way ||
          e.part != part_want || e.part_unknown != unknown_want || e.addr != addr_want ||
          (word >= 0 && (e.kind == ERR_DATA_CE || e.kind == ERR_DATA_UE) && e.word != word))
      tb_error($sformatf(
               "%s: entry %0d is %s; expected %s bank %0d set %02h way %0d word %0d part %0d%s addr %010h",
               what,
               i,
               err_entry_text(
                   e
               ),
               err_kind_name(
                   kinds[i]
               ),
               bank,
               set,
               way,
               word,
               part_want,
               err_unknown_text(unknown_want),
               addr_want
               ));
  end
endtask

task automatic err_counts(output int unsigned ce, output int unsigned ue);
  bit [APB_DATA_W-1:0] data;
  err_read(ERR_CE_COUNT, data);
  ce = data;
  err_read(ERR_UE_COUNT, data);
  ue = data;
endtask

task automatic err_expect_counts(string what, int unsigned ce_want, int unsigned ue_want);
  int unsigned ce;
  int unsigned ue;
  err_counts(ce, ue);
  if (ce != ce_want || ue != ue_want)
    tb_error($sformatf(
             "%s: CE_COUNT %0d UE_COUNT %0d, expected %0d and %0d", what, ce, ue, ce_want, ue_want
             ));
endtask

task automatic err_corr_count(int unsigned bank, int unsigned way, output int unsigned count);
  bit [APB_DATA_W-1:0] data;
  err_read(ERR_CORR_COUNT + APB_ADDR_W'(4 * (16 * bank + way)), data);
  count = data[15:0];
endtask

// Scrubber off and no automatic retirement, so every error event comes from the test
task automatic err_quiet(bit scrub_off, output bit ok);
  ok = 1'b1;
  if (scrub_off) err_write(ERR_SCRUB_INTERVAL, 32'd0, ok);
  if (!ok) return;
  err_write(ERR_RETIRE_THRESH, 32'd0, ok);
endtask

// Two different random bits below width
function automatic bit [TAG_CW_W-1:0] err_two_bits(int unsigned width);
  int unsigned b0;
  int unsigned b1;
  b0 = stim.rng.below(width);
  b1 = (b0 + 1 + stim.rng.below(width - 1)) % width;
  return (TAG_CW_W'(1) << b0) | (TAG_CW_W'(1) << b1);
endfunction

// SCRUB PROBE COUNTING
bit err_count_iops;
longint unsigned err_iop_handshakes;
longint unsigned err_scrub_handshakes;

// A gate-level top has no internal op signals to count, so a test that counts them stops there
`ifdef GYB_GATE_LEVEL
always @(posedge i_clk) begin
  if (err_count_iops) $fatal(1, "scrub probe counting needs the RTL of gyb_l2_top");
end
`else
always @(posedge i_clk) begin
  if (err_count_iops) begin
    /*verilator unroll_disable*/ for (int b = 0; b < NUM_BANKS; b++) begin
      if (gyb_tb_top.u_dut.err_iop_valid[b] && gyb_tb_top.u_dut.err_iop_ready[b]) begin
        err_iop_handshakes++;
        if (gyb_tb_top.u_dut.err_iop[b].op == OP_SCRUB) err_scrub_handshakes++;
      end
    end
  end
end
`endif
