// Testbench types, shared state and stimulus classes.
package gyb_tb_pkg;
  import gyb_pkg::*;

  localparam int unsigned WATCHDOG_DEFAULT = 400_000;
  int unsigned rsp_timeout = 50_000;  // cycles an agent waits for one response
  int unsigned idle_scale = 1;  // stretches every wait for a slower device
  localparam int unsigned DRAM_WORD_W = ADDR_W - 5;
  localparam int unsigned INIT_CYCLES = NUM_SETS;  // tag init after reset

  // SHARED STATE
  int unsigned cycle;
  int unsigned errors;
  int unsigned error_limit = 20;
  bit rst_active;
  int unsigned rst_release_cycle;

  // BANK ARBITER GRANTS
  // Every op granted by a bank arbiter while arb_log_on is set, recorded by the arbiter's cover
  // bind, so a directed test can tell in which order ops of one set entered a bank pipeline
  typedef struct {
    int unsigned cycle;
    op_e op;
    set_t set;
    way_t way;
    bit full;
    int unsigned word;
    line_addr_t addr;
  } arb_grant_t;
  bit arb_log_on;
  arb_grant_t arb_log[$];

  // DRAM BACKING MEMORY
  bit [M_DATA_W-1:0] dram_mem[bit [DRAM_WORD_W-1:0]];
  bit dram_poison[bit [DRAM_WORD_W-1:0]];

  function automatic bit [7:0] dram_init_byte(bit [ADDR_W-1:0] a);
    bit [31:0] h;
    h = a[31:0] ^ {a[39:32], 24'h5A5A5A};
    h = h * 32'h9E37_79B1;
    h = h ^ (h >> 15);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    return h[7:0] ^ h[23:16];
  endfunction

  function automatic bit [M_DATA_W-1:0] dram_init_word(bit [DRAM_WORD_W-1:0] word);
    bit [M_DATA_W-1:0] d;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < M_DATA_W / 8; i++)
    d[8*i+:8] = dram_init_byte({word, 5'(i)});
    return d;
  endfunction

  function automatic void tb_error(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= error_limit) begin
      $display("[%0d] FAIL: error limit reached", cycle);
      $fatal(1, "error limit");
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  `include "gyb_rng.svh"
  `include "gyb_axi_txn.svh"
  `include "gyb_tb_audit.svh"
  `include "gyb_ref_model.svh"
  `include "gyb_dram_req.svh"
  `include "gyb_apb_host.svh"
  `include "gyb_reg_layer.svh"
  `include "gyb_maint_regs.svh"
  `include "gyb_policy.svh"
  `include "gyb_tb_stim.svh"

gyb_ref_model ref_model = new();

  // CORE AGENT CONTROLS
  gyb_axi_txn port_q[NUM_PORTS][$];
  gyb_axi_txn port_log[NUM_PORTS][$];  // completed, in completion order
  int unsigned port_outstanding[NUM_PORTS];
  int unsigned port_max_out[NUM_PORTS] = '{16, 16, 16, 16};
  // Bursts in flight per partition of a port, 0 for no limit. With a limit set, a burst of
  // another partition may leave the queue ahead, as from a second master behind the interconnect.
  int unsigned port_part_max_out[NUM_PORTS][NUM_PARTS];
  int unsigned port_part_out[NUM_PORTS][NUM_PARTS];
  int unsigned port_rready_pct[NUM_PORTS] = '{100, 100, 100, 100};
  int unsigned port_bready_pct[NUM_PORTS] = '{100, 100, 100, 100};
  int unsigned port_wvalid_pct[NUM_PORTS] = '{100, 100, 100, 100};
  bit port_ordered[NUM_PORTS];  // next request waits for the last W beat
  bit port_sep_ar_w[NUM_PORTS];  // no AR in a cycle whose W beat completes a write line
  bit port_keep_log[NUM_PORTS];
  bit [63:0] port_seed[NUM_PORTS];
  int unsigned port_seq[NUM_PORTS];

  // DRAM MODEL CONTROLS
  int unsigned dram_lat_min = 20;
  int unsigned dram_lat_max = 40;
  bit dram_reorder = 1'b1;
  bit dram_interleave = 1'b1;
  int unsigned dram_ready_pct = 100;
  int unsigned dram_slverr_pm;  // per mille of reads
  int unsigned dram_decerr_pm;
  int unsigned dram_wr_err_pm;
  int unsigned dram_drop_rd_pm;
  int unsigned dram_late_rd_pm;
  int unsigned dram_drop_wr_pm;
  int unsigned dram_late_wr_pm;
  int unsigned dram_late_cycles = 4000;
  bit dram_allow_poison;
  bit dram_faults_spare_predicted = 1'b1;  // no random faults on predicted partitions
  bit [63:0] dram_seed = 64'd7;

  // One-shot faults by line address
  bit dram_drop_rd_line[bit [LINE_ADDR_W-1:0]];
  bit dram_late_rd_line[bit [LINE_ADDR_W-1:0]];
  bit dram_err_rd_line[bit [LINE_ADDR_W-1:0]];
  bit dram_drop_wr_line[bit [LINE_ADDR_W-1:0]];
  bit dram_late_wr_line[bit [LINE_ADDR_W-1:0]];
  bit dram_err_rd_beat1_line[bit [LINE_ADDR_W-1:0]];  // SLVERR on the second beat only
  bit dram_err_wr_line[bit [LINE_ADDR_W-1:0]];  // write answered with dram_wr_err_resp
  bit [1:0] dram_wr_err_resp = 2'b10;
  // Reads whose ARID[4:0] (the MSHR index) has its bit set are never answered, or are answered
  // dram_late_cycles late while dram_late_rd_mshr is set
  bit [NUM_MSHR-1:0] dram_drop_rd_mshr;
  bit dram_late_rd_mshr;
  int unsigned dram_wr_err_part_pm[NUM_PARTS];  // write errors by AWUSER, spared or not
  int unsigned dram_beat_gap_min;  // RVALID low between the two beats of a line
  int unsigned dram_beat_gap_max;
  bit dram_hold_b;  // B responses held while set
  int unsigned dram_b_lat;  // cycles from a write's data to its B, 0 for the read latency
  int unsigned dram_ar_hold;  // ARREADY low for this many more cycles, counted down by the model
  int unsigned dram_ar_gap;  // ARREADY low for this many cycles after every AR handshake
  bit dram_rd_newest;  // R beats carry DRAM as it is when sent, writes since the AR included
  bit dram_check_wr_rd;  // no AW of a line while a read of it waits at ARVALID or is in flight

  // DRAM STATISTICS
  int unsigned dram_rd_count;
  int unsigned dram_wr_count;
  int unsigned dram_rd_out;
  int unsigned dram_wr_out;
  int unsigned dram_rd_out_max;
  int unsigned dram_wr_out_max;
  int unsigned dram_r_lines;  // completed line reads
  int unsigned dram_late_delivered;

  function automatic void reset_controls();
    foreach (port_max_out[p]) begin
      port_max_out[p] = 16;
      foreach (port_part_max_out[p][q]) port_part_max_out[p][q] = 0;
      port_rready_pct[p] = 100;
      port_bready_pct[p] = 100;
      port_wvalid_pct[p] = 100;
      port_ordered[p] = 1'b0;
      port_sep_ar_w[p] = 1'b0;
      port_keep_log[p] = 1'b0;
    end
    dram_lat_min = 20;
    dram_lat_max = 40;
    dram_reorder = 1'b1;
    dram_interleave = 1'b1;
    dram_ready_pct = 100;
    dram_slverr_pm = 0;
    dram_decerr_pm = 0;
    dram_wr_err_pm = 0;
    dram_drop_rd_pm = 0;
    dram_late_rd_pm = 0;
    dram_drop_wr_pm = 0;
    dram_late_wr_pm = 0;
    dram_allow_poison = 1'b0;
    dram_hold_b = 1'b0;
    dram_b_lat = 0;
    dram_ar_hold = 0;
    dram_ar_gap = 0;
    dram_rd_newest = 1'b0;
    dram_check_wr_rd = 1'b0;
    dram_beat_gap_min = 0;
    dram_beat_gap_max = 0;
    dram_wr_err_resp = 2'b10;
    dram_drop_rd_mshr = '0;
    dram_late_rd_mshr = 1'b0;
    foreach (dram_wr_err_part_pm[p]) dram_wr_err_part_pm[p] = 0;
  endfunction

  function automatic int unsigned total_outstanding();
    int unsigned n;
    n = 0;
    foreach (port_outstanding[p]) n += port_outstanding[p] + port_q[p].size();
    return n;
  endfunction
endpackage
