// Error unit: scrubbers, correction and recheck ops, injection, lost lines, log and counters.
module gyb_err
  import gyb_pkg::*;
  import gyb_regs_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cfg_t                          i_cfg,
    input  logic                          i_init_done,
    // EVENTS
    input  err_evt_t      [NUM_BANKS-1:0] i_bank_err,
    input  dram_err_evt_t                 i_mshr_err,
    input  dram_err_evt_t                 i_wbuf_err,
    // LOST LINES TO THE BANKS
    output lost_tab_t     [NUM_BANKS-1:0] o_lost,
    output logic          [NUM_BANKS-1:0] o_lost_new,
    // WRITE HOLD RELEASE
    input  hold_rel_t                     i_hold_rel,
    output hold_rel_ans_t                 o_hold_rel_ans,
    input  hold_status_t                  i_hold_status,
    // OPS TO THE BANK ARBITERS
    output logic          [NUM_BANKS-1:0] o_iop_valid,
    output iop_t          [NUM_BANKS-1:0] o_iop,
    input  logic          [NUM_BANKS-1:0] i_iop_ready,
    input  logic          [NUM_BANKS-1:0] i_inj_drop,
    // REGISTERS
    input  ereg_req_t                     i_ereg,
    output ereg_rsp_t                     o_ereg,
    output logic                          o_ce_evt,
    output logic                          o_ue_evt,
    // WAY RETIREMENT
    output logic                          o_retire_valid,
    output retire_req_t                   o_retire,
    input  logic                          i_retire_ack
);

  localparam int unsigned OPQ_DEPTH = 4;

  // EVENT STAGE
  err_evt_t      [NUM_BANKS-1:0] bank_evt_r;
  dram_err_evt_t                 mshr_evt_r;
  dram_err_evt_t                 wbuf_evt_r;

  hold_rel_t                     rel_r;
  hold_status_t                  hold_status_r;
  logic          [NUM_BANKS-1:0] inj_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_evt_r    <= '0;
      mshr_evt_r    <= '0;
      wbuf_evt_r    <= '0;
      rel_r         <= '0;
      hold_status_r <= '0;
      inj_drop_r    <= '0;
    end else begin
      bank_evt_r    <= i_bank_err;
      mshr_evt_r    <= i_mshr_err;
      wbuf_evt_r    <= i_wbuf_err;
      rel_r         <= i_hold_rel;
      hold_status_r <= i_hold_status;
      inj_drop_r    <= i_inj_drop;
    end
  end

  // COUNTED EVENTS
  // A tag single-bit error is logged and counted once, whichever of its reports the op queue
  // keeps.
  logic     [NUM_BANKS-1:0] evt_keep;
  err_evt_t [NUM_BANKS-1:0] count_evt;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      count_evt[b]       = bank_evt_r[b];
      count_evt[b].valid = bank_evt_r[b].valid && evt_keep[b];
    end
  end

  // RELEASE ANSWER
  logic          [NUM_BANKS-1:0] rel_bank;
  logic          [NUM_BANKS-1:0] rel_accept;
  hold_rel_ans_t                 rel_ans_r;
  logic                          rel_refused;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rel_bank[b] = rel_r.valid && (line_bank(rel_r.addr) == bank_t'(b));
    end
  end

  assign rel_refused = rel_r.valid && ((rel_accept & rel_bank) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_ans_r <= '0;
    end else begin
      rel_ans_r.valid  <= rel_r.valid;
      rel_ans_r.accept <= rel_r.valid && !rel_refused;
    end
  end

  assign o_hold_rel_ans = rel_ans_r;

  // REGISTER FILE
  logic           [SCRUB_INTERVAL_W-1:0]                                   scrub_interval;
  logic           [ RETIRE_THRESH_W-1:0]                                   retire_thresh;
  err_log_entry_t                                                          log_head;
  logic                                                                    log_head_part_unknown;
  logic           [     LOG_COUNT_W-1:0]                                   log_count;
  logic           [  LOG_OVERFLOW_W-1:0]                                   log_overflow;
  logic           [     ERR_COUNT_W-1:0]                                   ce_count;
  logic           [     ERR_COUNT_W-1:0]                                   ue_count;
  logic                                                                    log_pop;
  logic                                                                    log_clear_overflow;
  logic                                                                    clear_ce;
  logic                                                                    clear_ue;
  logic           [       NUM_BANKS-1:0]                                   lost_clear;
  logic           [       NUM_BANKS-1:0][LOST_EXACT-1:0]                   exact_clear;
  logic           [       NUM_BANKS-1:0][  NUM_WAYS-1:0][CORR_COUNT_W-1:0] corr_count;
  logic                                                                    corr_clear;
  bank_t                                                                   corr_clear_bank;
  way_t                                                                    corr_clear_way;
  logic                                                                    inj_valid;
  bank_t                                                                   inj_bank;
  iop_t                                                                    inj;
  logic           [       NUM_BANKS-1:0]                                   inj_take;
  logic           [       NUM_BANKS-1:0]                                   inj_granted;

  gyb_err_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_ereg                 (i_ereg),
      .o_ereg                 (o_ereg),
      .o_scrub_interval       (scrub_interval),
      .o_retire_thresh        (retire_thresh),
      .i_log_head             (log_head),
      .i_log_head_part_unknown(log_head_part_unknown),
      .i_log_count            (log_count),
      .i_log_overflow         (log_overflow),
      .i_ce_count             (ce_count),
      .i_ue_count             (ue_count),
      .o_log_pop              (log_pop),
      .o_log_clear_overflow   (log_clear_overflow),
      .o_clear_ce             (clear_ce),
      .o_clear_ue             (clear_ue),
      .i_lost                 (o_lost),
      .o_lost_clear           (lost_clear),
      .o_exact_clear          (exact_clear),
      .i_hold_status          (hold_status_r),
      .i_rel_refused          (rel_refused),
      .i_corr_count           (corr_count),
      .o_corr_clear           (corr_clear),
      .o_corr_clear_bank      (corr_clear_bank),
      .o_corr_clear_way       (corr_clear_way),
      .o_inj_valid            (inj_valid),
      .o_inj_bank             (inj_bank),
      .o_inj                  (inj),
      .i_inj_take             (|inj_take),
      .i_inj_granted          (|inj_granted),
      .i_inj_drop             (inj_drop_r[inj_bank])
  );

  // PER BANK
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic scrub_due;
    set_t scrub_set;
    way_t scrub_way;
    logic scrub_take;
    logic scrub_granted;

    gyb_err_scrub u_scrub (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_init_done(i_init_done),
        .i_interval (scrub_interval),
        .i_retired  (i_cfg.retired[b]),
        .o_due      (scrub_due),
        .o_set      (scrub_set),
        .o_way      (scrub_way),
        .i_take     (scrub_take),
        .i_granted  (scrub_granted)
    );

    gyb_err_opq #(
        .DEPTH(OPQ_DEPTH)
    ) u_opq (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_inj_valid    (inj_valid && inj_bank == bank_t'(b)),
        .i_inj          (inj),
        .o_inj_take     (inj_take[b]),
        .o_inj_granted  (inj_granted[b]),
        .i_evt          (bank_evt_r[b]),
        .o_evt_keep     (evt_keep[b]),
        .i_scrub_due    (scrub_due),
        .i_scrub_set    (scrub_set),
        .i_scrub_way    (scrub_way),
        .o_scrub_take   (scrub_take),
        .o_scrub_granted(scrub_granted),
        .o_iop_valid    (o_iop_valid[b]),
        .o_iop          (o_iop[b]),
        .i_iop_ready    (i_iop_ready[b])
    );

    gyb_err_lost #(
        .BANK_INDEX(b)
    ) u_lost (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_cfg        (i_cfg),
        .i_evt        (i_bank_err[b]),
        .i_clear      (lost_clear[b]),
        .i_exact_clear(exact_clear[b]),
        .i_rel_valid  (rel_bank[b]),
        .i_rel_addr   (rel_r.addr),
        .o_rel_accept (rel_accept[b]),
        .o_tab        (o_lost[b]),
        .o_new        (o_lost_new[b])
    );
  end

  // LOG AND COUNTERS
  gyb_err_log u_log (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_bank_evt         (count_evt),
      .i_mshr_evt         (mshr_evt_r),
      .i_wbuf_evt         (wbuf_evt_r),
      .i_pop              (log_pop),
      .i_clear_overflow   (log_clear_overflow),
      .i_clear_ce         (clear_ce),
      .i_clear_ue         (clear_ue),
      .o_head             (log_head),
      .o_head_part_unknown(log_head_part_unknown),
      .o_count            (log_count),
      .o_overflow         (log_overflow),
      .o_ce_count         (ce_count),
      .o_ue_count         (ue_count),
      .o_ce_evt           (o_ce_evt),
      .o_ue_evt           (o_ue_evt)
  );

  // CORRECTIONS AND RETIREMENT
  gyb_err_corr u_corr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bank_evt    (count_evt),
      .i_retired     (i_cfg.retired),
      .i_thresh      (retire_thresh),
      .i_clear       (corr_clear),
      .i_clear_bank  (corr_clear_bank),
      .i_clear_way   (corr_clear_way),
      .o_count       (corr_count),
      .o_retire_valid(o_retire_valid),
      .o_retire      (o_retire),
      .i_retire_ack  (i_retire_ack)
  );

`ifndef SYNTHESIS
  a_one_injection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(inj_take));

  a_one_release_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rel_bank));

  a_ereg_error_only_for_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ereg.slverr |-> $past(i_ereg.write));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_checks
    a_ready_needs_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_iop_ready[b] |-> o_iop_valid[b]);

    a_drop_of_injection :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        inj_drop_r[b] |-> (inj_bank == bank_t'(b)));
  end
`endif

endmodule
