// Error log FIFO and the corrected and uncorrectable event counters.
module gyb_err_log
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  err_evt_t       [     NUM_BANKS-1:0] i_bank_evt,
    input  dram_err_evt_t                       i_mshr_evt,
    input  dram_err_evt_t                       i_wbuf_evt,
    // REGISTER ACTIONS
    input  logic                                i_pop,
    input  logic                                i_clear_overflow,
    input  logic                                i_clear_ce,
    input  logic                                i_clear_ue,
    // STATE
    output err_log_entry_t                      o_head,
    output logic                                o_head_part_unknown,
    output logic           [   LOG_COUNT_W-1:0] o_count,
    output logic           [LOG_OVERFLOW_W-1:0] o_overflow,
    output logic           [   ERR_COUNT_W-1:0] o_ce_count,
    output logic           [   ERR_COUNT_W-1:0] o_ue_count,
    output logic                                o_ce_evt,
    output logic                                o_ue_evt
);

  localparam int unsigned SOURCES = NUM_BANKS + 2;
  localparam int unsigned PTR_W = $clog2(ERR_LOG_DEPTH);
  localparam int unsigned SRC_COUNT_W = $clog2(SOURCES + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [SRC_COUNT_W-1:0] src_count_t;

  // ENTRIES OF THIS CYCLE
  // Banks 0 to 3, then the MSHR unit, then the writeback buffer.
  logic           [SOURCES-1:0] src_valid;
  logic           [SOURCES-1:0] src_ce;
  err_log_entry_t [SOURCES-1:0] src_entry;
  logic           [SOURCES-1:0] src_part_unknown;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic err_log_entry_t dram_entry(dram_err_evt_t evt);
    err_log_entry_t entry;
    entry      = '0;
    entry.kind = evt.kind;
    entry.bank = line_bank(evt.addr);
    entry.addr = evt.addr;
    entry.part = evt.part;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      src_valid[b]          = i_bank_evt[b].valid && (i_bank_evt[b].kind != ERR_NONE);
      src_ce[b]             = i_bank_evt[b].kind inside {ERR_TAG_CE, ERR_DATA_CE};
      src_entry[b].kind     = i_bank_evt[b].kind;
      src_entry[b].bank     = bank_t'(b);
      src_entry[b].set      = i_bank_evt[b].set;
      src_entry[b].way      = i_bank_evt[b].way;
      src_entry[b].word     = i_bank_evt[b].word;
      src_entry[b].addr     = i_bank_evt[b].addr;
      src_entry[b].syndrome = i_bank_evt[b].syndrome;
      src_entry[b].part     = i_bank_evt[b].part;
      src_part_unknown[b]   = i_bank_evt[b].part_unknown;
    end
    src_valid[NUM_BANKS]          = i_mshr_evt.valid && (i_mshr_evt.kind != ERR_NONE);
    src_ce[NUM_BANKS]             = 1'b0;
    src_entry[NUM_BANKS]          = dram_entry(i_mshr_evt);
    src_part_unknown[NUM_BANKS]   = 1'b0;
    src_valid[NUM_BANKS+1]        = i_wbuf_evt.valid && (i_wbuf_evt.kind != ERR_NONE);
    src_ce[NUM_BANKS+1]           = 1'b0;
    src_entry[NUM_BANKS+1]        = dram_entry(i_wbuf_evt);
    src_part_unknown[NUM_BANKS+1] = 1'b0;
  end

  // COUNTS OF THIS CYCLE
  src_count_t               num_valid;
  src_count_t               num_ce;
  src_count_t               num_ue;
  src_count_t [SOURCES-1:0] rank;

  always_comb begin
    num_valid = '0;
    num_ce    = '0;
    for (int i = 0; i < SOURCES; i++) begin
      rank[i]   = num_valid;
      num_valid = num_valid + src_count_t'(src_valid[i]);
      num_ce    = num_ce + src_count_t'(src_valid[i] && src_ce[i]);
    end
    num_ue = num_valid - num_ce;
  end

  // FIFO
  err_log_entry_t [ERR_LOG_DEPTH-1:0] entry_r;
  logic           [ERR_LOG_DEPTH-1:0] part_unknown_r;
  ptr_t                               head_r;
  logic           [  LOG_COUNT_W-1:0] count_r;
  logic                               pop;
  logic           [  LOG_COUNT_W-1:0] room;
  logic           [      SOURCES-1:0] accept;
  ptr_t                               tail;
  src_count_t                         pushed;

  assign pop  = i_pop && (count_r != '0);
  assign room = LOG_COUNT_W'(ERR_LOG_DEPTH) - count_r + LOG_COUNT_W'(pop);
  assign tail = head_r + ptr_t'(count_r);

  always_comb begin
    pushed = '0;
    for (int i = 0; i < SOURCES; i++) begin
      accept[i] = src_valid[i] && (LOG_COUNT_W'(rank[i]) < room);
      pushed    = pushed + src_count_t'(accept[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + ptr_t'(pop);
      count_r <= count_r - LOG_COUNT_W'(pop) + LOG_COUNT_W'(pushed);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < ERR_LOG_DEPTH; s++) begin
      for (int i = 0; i < SOURCES; i++) begin
        if (accept[i] && (tail + ptr_t'(rank[i])) == ptr_t'(s)) begin
          entry_r[s]        <= src_entry[i];
          part_unknown_r[s] <= src_part_unknown[i];
        end
      end
    end
  end

  assign o_head              = (count_r != '0) ? entry_r[head_r] : '0;
  assign o_head_part_unknown = (count_r != '0) && part_unknown_r[head_r];
  assign o_count             = count_r;

  // COUNTERS
  // A clearing write zeroes a counter and the events of the same cycle are added after it.
  function automatic logic [ERR_COUNT_W-1:0] sat_add(logic [ERR_COUNT_W-1:0] value,
                                                     src_count_t inc);
    logic [ERR_COUNT_W:0] sum;
    sum = {1'b0, value} + (ERR_COUNT_W + 1)'(inc);
    return sum[ERR_COUNT_W] ? '1 : sum[ERR_COUNT_W-1:0];
  endfunction

  logic [LOG_OVERFLOW_W-1:0] overflow_r;
  logic [   ERR_COUNT_W-1:0] ce_r;
  logic [   ERR_COUNT_W-1:0] ue_r;
  logic                      ce_evt_r;
  logic                      ue_evt_r;
  logic [   ERR_COUNT_W-1:0] overflow_sum;

  assign overflow_sum = sat_add(
      ERR_COUNT_W'(i_clear_overflow ? '0 : overflow_r), num_valid - pushed
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= '0;
      ce_r       <= '0;
      ue_r       <= '0;
      ce_evt_r   <= 1'b0;
      ue_evt_r   <= 1'b0;
    end else begin
      overflow_r <= (overflow_sum > ERR_COUNT_W'({LOG_OVERFLOW_W{1'b1}})) ? '1 :
          overflow_sum[LOG_OVERFLOW_W-1:0];
      ce_r <= sat_add(i_clear_ce ? '0 : ce_r, num_ce);
      ue_r <= sat_add(i_clear_ue ? '0 : ue_r, num_ue);
      ce_evt_r <= (num_ce != '0);
      ue_evt_r <= (num_ue != '0);
    end
  end

  assign o_overflow = overflow_r;
  assign o_ce_count = ce_r;
  assign o_ue_count = ue_r;
  assign o_ce_evt   = ce_evt_r;
  assign o_ue_evt   = ue_evt_r;

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= LOG_COUNT_W'(ERR_LOG_DEPTH));

  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LOG_COUNT_W'(pushed) <= room);

  for (genvar i = 1; i < SOURCES; i++) begin : g_order
    a_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept[i] |-> !(src_valid[i-1] && !accept[i-1]));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_kind
    a_bank_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        src_valid[b] |-> i_bank_evt[b].kind inside {[ERR_TAG_CE : ERR_WB_POISON]});

    // Only an unreadable tag can leave the partition unknown, and then it and the address above
    // the index read 0
    a_part_unknown_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        src_valid[b] && i_bank_evt[b].part_unknown |->
        i_bank_evt[b].kind inside {ERR_TAG_UE, ERR_TAG_LOST} && (i_bank_evt[b].part == '0) &&
        (i_bank_evt[b].addr[LINE_ADDR_W-1:BANK_W+SET_W] == '0));
  end
`endif

endmodule
