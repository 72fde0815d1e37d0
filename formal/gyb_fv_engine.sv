// Maintenance engine sequencing and the places its plan allows, against free banks and tables.
module gyb_fv_engine
  import gyb_pkg::*;
(
    input logic                        i_clk,
    // FREE INPUTS
    input logic                        i_start,
    input maint_cmd_t                  i_cmd,
    input part_table_t                 i_shadow,
    input part_t                       i_shadow_pool,
    input part_table_t                 i_table,
    input part_t                       i_pool,
    input logic        [NUM_BANKS-1:0] i_iop_ready,
    input logic        [NUM_BANKS-1:0] i_rsp_valid,
    input maint_rsp_t  [NUM_BANKS-1:0] i_rsp
);

  localparam int unsigned START_DELAY = 8;
  localparam int unsigned AGE_W = 5;
  localparam logic [2:0] ST_IDLE = 3'd0;  // engine state encoding
  localparam logic [2:0] ST_PLAN = 3'd1;
  localparam logic [2:0] ST_SETTLE = 3'd2;
  localparam logic [2:0] ST_RUN = 3'd3;
  localparam logic [2:0] ST_SWAP = 3'd4;
  localparam logic [2:0] ST_INIT = 3'd5;

  // RESET
  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // DEVICE
  cfg_t                                          cfg;
  maint_status_t                                 status;
  logic            [NUM_BANKS-1:0][NUM_WAYS-1:0] retired;
  logic                                          swap;
  logic                                          hold;
  maint_restrict_t [NUM_BANKS-1:0]               restrict_out;
  maint_ctx_t      [NUM_BANKS-1:0]               ctx;
  logic            [NUM_BANKS-1:0]               iop_valid;
  iop_t            [NUM_BANKS-1:0]               iop;
  logic                                          start;

  // The register unit starts a command only when the engine is idle.
  assign start = rst_n && i_start && !status.busy;

  always_comb begin
    cfg              = '0;
    cfg.table_active = i_table;
    cfg.pool_id      = i_pool;
    cfg.retired      = retired;
  end

  gyb_maint #(
      .START_DELAY(START_DELAY)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_start      (start),
      .i_cmd        (i_cmd),
      .i_shadow     (i_shadow),
      .i_shadow_pool(i_shadow_pool),
      .o_status     (status),
      .o_retired    (retired),
      .o_swap       (swap),
      .o_hold       (hold),
      .o_restrict   (restrict_out),
      .o_ctx        (ctx),
      .o_iop_valid  (iop_valid),
      .o_iop        (iop),
      .i_iop_ready  (i_iop_ready),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp        (i_rsp)
  );

  // ENVIRONMENT
  // Tables only change while the engine is idle; the swap itself is outside this harness.
  part_table_t shadow_r;
  part_t       shadow_pool_r;
  part_table_t table_r;
  part_t       pool_r;
  maint_cmd_t  cmd_r;
  logic        busy_r;

  always_ff @(posedge i_clk) begin
    shadow_r      <= i_shadow;
    shadow_pool_r <= i_shadow_pool;
    table_r       <= i_table;
    pool_r        <= i_pool;
    busy_r        <= status.busy;
    if (start) begin
      cmd_r <= i_cmd;
    end
  end

  always_comb begin
    if (rst_n && busy_r && status.busy) begin
      assume (i_shadow == shadow_r);
      assume (i_shadow_pool == shadow_pool_r);
      assume (i_table == table_r);
      assume (i_pool == pool_r);
    end
  end

  // COMMAND
  logic sweep;

  assign sweep = cmd_r.kind inside {MCMD_COMMIT, MCMD_RETIRE, MCMD_RESTORE};

  // GHOSTS
  logic [AGE_W-1:0] restrict_age_r;  // cycles the limits have been on, saturating
  logic window;  // a sweep's plan is loaded and its limits are on
  logic [16:0] wb_seen_r;
  logic walk_busy;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_q;
  logic [2:0] state_q;
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_start_r;  // retired ways when the command started
  logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_after;  // what the command leaves retired
  logic init_ran_r;  // a restore's tag init walk has ended

  logic window_q;
  maint_place_t [NUM_BANKS-1:0][NUM_PARTS-1:0] place_q;
  maint_restrict_t [NUM_BANKS-1:0] restrict_q;

  logic rst_q;

  always_ff @(posedge i_clk) begin
    rst_q      <= rst_n;
    retired_q  <= retired;
    state_q    <= u_dut.state_r;
    window_q   <= window;
    place_q    <= u_dut.plan_place;
    restrict_q <= u_dut.plan_restrict;
  end

  assign window = status.busy && sweep && (u_dut.state_r != ST_PLAN);
  assign walk_busy = (u_dut.walk_busy != '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      restrict_age_r <= '0;
      wb_seen_r      <= '0;
    end else begin
      if (!restrict_out[0].active) begin
        restrict_age_r <= '0;
      end else if (restrict_age_r != '1) begin
        restrict_age_r <= restrict_age_r + AGE_W'(1);
      end
      if (start) begin
        wb_seen_r <= '0;
      end else if (status.busy && !wb_seen_r[16]) begin
        wb_seen_r <= wb_seen_r + 17'($countones(u_dut.walk_wb_done));
      end
      if (start) begin
        retired_start_r <= retired;
        init_ran_r      <= 1'b0;
      end else if ((u_dut.state_r == ST_INIT) && !walk_busy) begin
        init_ran_r <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      retired_after[b] = retired_start_r[b];
      if (cmd_r.banks[b] && (cmd_r.kind == MCMD_RETIRE)) retired_after[b][cmd_r.way] = 1'b1;
      if (cmd_r.banks[b] && (cmd_r.kind == MCMD_RESTORE)) retired_after[b][cmd_r.way] = 1'b0;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      p_walk_in_run :
      assert (!walk_busy || (u_dut.state_r == ST_RUN) || (u_dut.state_r == ST_INIT));
      p_limits_whole_sweep : assert (!window || restrict_out[0].active);
      p_limits_before_walk :
      assert (!(u_dut.walk_start && sweep) || (32'(restrict_age_r) >= START_DELAY));
      p_plan_stable : assert (!(window && window_q) || (u_dut.plan_place == place_q));
      p_limits_stable : assert (!(window && window_q) || (u_dut.plan_restrict == restrict_q));
      p_swap_after_walk : assert (!hold || (!walk_busy && (iop_valid == '0)));
      p_ops_in_run :
      assert ((iop_valid == '0) || (u_dut.state_r == ST_RUN) || (u_dut.state_r == ST_INIT));
      // Retired ways hold still while a command runs, so a restored way is allocated and looked
      // up only after the swap, and change at the swap to the command's new configuration.
      p_retired_while_busy : assert (!(busy_r && status.busy) || (retired == retired_q));
      p_retired_at_swap : assert (!(rst_q && (state_q == ST_SWAP)) || (retired == retired_after));
      p_restore_init_before_sweep :
      assert (!((cmd_r.kind == MCMD_RESTORE) && (u_dut.state_r == ST_RUN)) || init_ran_r);
      p_restore_init_before_swap : assert (!(hold && (cmd_r.kind == MCMD_RESTORE)) || init_ran_r);
      p_wb_count : assert (!status.busy || wb_seen_r[16] || (16'(wb_seen_r) == status.wb_count));

      // induction lemmas
      l_age :
      assert (!(sweep && (u_dut.state_r == ST_SETTLE)) ||
              ((32'(restrict_age_r) + 32'(u_dut.settle_r)) >= START_DELAY));
      l_age_init :
      assert (!(sweep && (u_dut.state_r == ST_INIT)) || (32'(restrict_age_r) >= START_DELAY));
      l_limits_flag : assert (restrict_out[0].active == u_dut.restrict_on_r);
      l_busy_state : assert (status.busy == (u_dut.state_r != ST_IDLE));
      l_cmd : assert (!status.busy || (u_dut.cmd_r == cmd_r));
      l_state : assert (u_dut.state_r <= ST_INIT);
      l_init_restore : assert (!(u_dut.state_r == ST_INIT) || (cmd_r.kind == MCMD_RESTORE));
      l_init_ran :
      assert (!((cmd_r.kind == MCMD_RESTORE) && (u_dut.state_r == ST_SWAP)) || init_ran_r);
      l_retired_start : assert (!status.busy || (retired == retired_start_r));
      l_retired_new : assert (!status.busy || (u_dut.retired_new_r == retired_after));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    always_comb begin
      if (rst_n) begin
        l_walk_idle : assert (u_dut.g_walk[b].u_walk.busy_r || !u_dut.g_walk[b].u_walk.out_valid_r);
        // tag init ops come from the init walk and probes from the sweep; the free banks here
        // may answer ops that were never sent, so a writeback is not tied to either
        p_tinit_in_init :
        assert (!(iop_valid[b] && (iop[b].op == OP_TINIT)) || (u_dut.state_r == ST_INIT));
        p_probe_in_run :
        assert (!(iop_valid[b] && (iop[b].op == OP_PROBE)) || (u_dut.state_r == ST_RUN));
      end
    end
  end

  // NON-VACUITY
  always_comb begin
    if (rst_n) begin
      c_commit_walk : cover (walk_busy && (cmd_r.kind == MCMD_COMMIT) && (iop_valid != '0));
      c_retire_swap : cover (hold && (cmd_r.kind == MCMD_RETIRE));
      c_restore_init : cover ((u_dut.state_r == ST_INIT) && (iop_valid != '0));
      c_restore_swap : cover (hold && (cmd_r.kind == MCMD_RESTORE));
    end
  end

endmodule
