// Maintenance engine: cache maintenance commands, repartition sweeps and way retirement.
module gyb_maint
  import gyb_pkg::*;
#(
    parameter int unsigned START_DELAY = 8  // cycles from the allocation limits to the sweep
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  cfg_t                                          i_cfg,
    // COMMANDS
    input  logic                                          i_start,
    input  maint_cmd_t                                    i_cmd,
    input  part_table_t                                   i_shadow,
    input  part_t                                         i_shadow_pool,
    output maint_status_t                                 o_status,
    output logic            [NUM_BANKS-1:0][NUM_WAYS-1:0] o_retired,
    output logic                                          o_swap,
    // BANKS
    output logic                                          o_hold,
    output maint_restrict_t [NUM_BANKS-1:0]               o_restrict,
    output maint_ctx_t      [NUM_BANKS-1:0]               o_ctx,
    output logic            [NUM_BANKS-1:0]               o_iop_valid,
    output iop_t            [NUM_BANKS-1:0]               o_iop,
    input  logic            [NUM_BANKS-1:0]               i_iop_ready,
    input  logic            [NUM_BANKS-1:0]               i_rsp_valid,
    input  maint_rsp_t      [NUM_BANKS-1:0]               i_rsp
);

  localparam int unsigned DELAY_W = $clog2(START_DELAY + 1);
  localparam int unsigned WB_COUNT_W = 16;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PLAN,
    ST_SETTLE,
    ST_RUN,
    ST_SWAP,
    ST_INIT
  } state_e;

  typedef logic [NUM_BANKS-1:0][NUM_WAYS-1:0] retired_t;

  state_e                        state_r;
  maint_cmd_t                    cmd_r;
  retired_t                      retired_r;
  retired_t                      retired_new_r;
  set_t                          addr_set_r;
  logic          [  DELAY_W-1:0] settle_r;
  logic                          restrict_on_r;
  maint_status_t                 status_r;

  // COMMAND DECODE
  logic                          sweep;
  logic          [NUM_BANKS-1:0] banks;
  retired_t                      cmd_ways;
  set_t                          start_set;

  assign sweep = cmd_r.kind inside {MCMD_COMMIT, MCMD_RETIRE, MCMD_RESTORE};

  always_comb begin
    unique case (cmd_r.kind)
      MCMD_COMMIT:   banks = '1;
      MCMD_CMO_ADDR: banks = NUM_BANKS'(1) << line_bank(cmd_r.addr);
      default:       banks = cmd_r.banks;
    endcase
    for (int b = 0; b < NUM_BANKS; b++) begin
      cmd_ways[b] = i_cmd.banks[b] ? way_bit(i_cmd.way) : '0;
    end
  end

  function automatic way_mask_t way_bit(way_t way);
    return way_mask_t'(1) << way;
  endfunction

  // Set of a by-address command under the partition's mapping in force
  always_comb begin
    part_t d;
    d = domain_of(i_cfg, i_cmd.part, line_bank(i_cmd.addr));
    start_set = translate_set(line_index(i_cmd.addr), i_cfg.table_active[d].base,
                              i_cfg.table_active[d].size);
  end

  // NEW CONFIGURATION
  part_table_t table_new;
  part_t pool_new;
  logic plan_load;
  maint_restrict_t [NUM_BANKS-1:0] plan_restrict;
  maint_place_t [NUM_BANKS-1:0][NUM_PARTS-1:0] plan_place;

  // The shadow table cannot change while the engine is busy.
  assign table_new = (cmd_r.kind == MCMD_COMMIT) ? i_shadow : i_cfg.table_active;
  assign pool_new  = (cmd_r.kind == MCMD_COMMIT) ? i_shadow_pool : i_cfg.pool_id;
  assign plan_load = (state_r == ST_PLAN);

  gyb_maint_plan u_plan (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (plan_load),
      .i_cfg        (i_cfg),
      .i_table_new  (table_new),
      .i_pool_new   (pool_new),
      .i_retired_new(retired_new_r),
      .o_restrict   (plan_restrict),
      .o_place      (plan_place)
  );

  // WALKERS
  logic walk_start;
  logic [NUM_BANKS-1:0] walk_busy;
  logic [NUM_BANKS-1:0] walk_wb_done;
  logic [NUM_BANKS-1:0] walk_poison;
  cmo_e walk_cmo;
  set_t walk_first;
  set_t walk_last;

  assign walk_cmo = sweep ? CMO_CLEANINV : cmd_r.cmo;
  assign walk_first = (cmd_r.kind == MCMD_CMO_ADDR) ? addr_set_r : '0;
  assign walk_last = (cmd_r.kind == MCMD_CMO_ADDR) ? addr_set_r : set_t'(NUM_SETS - 1);

  // A restore writes the way's tags in a walk of its own, then sweeps in a second one.
  assign walk_start = ((state_r == ST_SETTLE) && (settle_r == '0)) ||
      ((state_r == ST_INIT) && (walk_busy == '0));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_walk
    gyb_maint_walk u_walk (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (walk_start && banks[b]),
        .i_tinit    (state_r == ST_INIT),
        .i_cmo      (walk_cmo),
        .i_way      (cmd_r.way),
        .i_part     (cmd_r.part),
        .i_addr     (cmd_r.addr),
        .i_first    (walk_first),
        .i_last     (walk_last),
        .o_busy     (walk_busy[b]),
        .o_iop_valid(o_iop_valid[b]),
        .o_iop      (o_iop[b]),
        .i_iop_ready(i_iop_ready[b]),
        .i_rsp_valid(i_rsp_valid[b]),
        .i_rsp      (i_rsp[b]),
        .o_wb_done  (walk_wb_done[b]),
        .o_poison   (walk_poison[b])
    );
  end

  // SEQUENCE
  logic finish;
  logic [WB_COUNT_W:0] wb_sum;

  assign finish = ((state_r == ST_RUN) && (walk_busy == '0) && !sweep) || (state_r == ST_SWAP);
  assign wb_sum = (WB_COUNT_W + 1)'(status_r.wb_count) + (WB_COUNT_W + 1)'($countones(
      walk_wb_done
  ));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_IDLE;
      cmd_r         <= '0;
      retired_r     <= '0;
      retired_new_r <= '0;
      addr_set_r    <= '0;
      settle_r      <= '0;
      restrict_on_r <= 1'b0;
      status_r      <= '0;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r         <= ST_PLAN;
            cmd_r           <= i_cmd;
            addr_set_r      <= start_set;
            status_r        <= '0;
            status_r.busy   <= 1'b1;
            status_r.commit <= (i_cmd.kind == MCMD_COMMIT);
            unique case (i_cmd.kind)
              MCMD_RETIRE:  retired_new_r <= retired_r | cmd_ways;
              MCMD_RESTORE: retired_new_r <= retired_r & ~cmd_ways;
              default:      retired_new_r <= retired_r;
            endcase
          end
        end
        ST_PLAN: begin
          state_r       <= ST_SETTLE;
          settle_r      <= DELAY_W'(START_DELAY);
          restrict_on_r <= sweep;
        end
        ST_SETTLE: begin
          settle_r <= settle_r - DELAY_W'(1);
          if (settle_r == '0) begin
            state_r <= (cmd_r.kind == MCMD_RESTORE) ? ST_INIT : ST_RUN;
          end
        end
        ST_INIT: begin
          if (walk_busy == '0) begin
            state_r <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (walk_busy == '0) begin
            state_r <= sweep ? ST_SWAP : ST_IDLE;
          end
        end
        default: begin
          state_r       <= ST_IDLE;
          retired_r     <= retired_new_r;
          restrict_on_r <= 1'b0;
        end
      endcase

      if (status_r.busy) begin
        status_r.wb_count <= wb_sum[WB_COUNT_W] ? '1 : wb_sum[WB_COUNT_W-1:0];
        status_r.error    <= status_r.error || (walk_poison != '0);
      end
      if (finish) begin
        status_r.busy <= 1'b0;
        status_r.done <= 1'b1;
      end
    end
  end

  // OUTPUTS
  // The swap cycle grants nothing in any bank, so every op sees one table or the other. A
  // restored way stays retired until the swap, so nothing allocates it or looks it up before its
  // tags are written.
  assign o_hold    = (state_r == ST_SWAP);
  assign o_swap    = (state_r == ST_SWAP) && (cmd_r.kind == MCMD_COMMIT);
  assign o_retired = retired_r;
  assign o_status  = status_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      o_restrict[b]        = plan_restrict[b];
      o_restrict[b].active = restrict_on_r;
      o_ctx[b].part        = cmd_r.part;
      o_ctx[b].way         = cmd_r.way;
      o_ctx[b].tag         = line_tag(cmd_r.addr);
      o_ctx[b].retired     = retired_r[b];
      o_ctx[b].place       = plan_place[b];
      unique case (cmd_r.kind)
        MCMD_CMO_ADDR: o_ctx[b].scope = MSCOPE_ADDR;
        MCMD_CMO_PART: o_ctx[b].scope = MSCOPE_PART;
        MCMD_CMO_WAY:  o_ctx[b].scope = MSCOPE_WAY;
        default:       o_ctx[b].scope = MSCOPE_SWEEP;
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);
  a_busy_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) status_r.busy == (state_r != ST_IDLE));
  a_ops_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_iop_valid != '0 |-> state_r inside {ST_INIT, ST_RUN});
  a_swap_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold |-> restrict_on_r && (walk_busy == '0) && (o_iop_valid == '0));
  a_restrict_sweep_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restrict_on_r |-> sweep);
  a_retired_only_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      retired_r
  ) |-> $past(
      state_r == ST_SWAP
  ));
  a_shadow_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restrict_on_r && $past(
      restrict_on_r
  ) && (cmd_r.kind == MCMD_COMMIT) |-> $stable(
      i_shadow
  ) && $stable(
      i_shadow_pool
  ));
  a_table_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE && $past(
      state_r != ST_IDLE
  ) |-> $stable(
      i_cfg.table_active
  ));
  // SWEEP WINDOW
  logic in_window;
  logic [WB_COUNT_W:0] wb_seen_r;

  assign in_window = state_r inside {ST_SETTLE, ST_INIT, ST_RUN, ST_SWAP};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_seen_r <= '0;
    end else if ((state_r == ST_IDLE) && i_start) begin
      wb_seen_r <= '0;
    end else if (status_r.busy && !wb_seen_r[WB_COUNT_W]) begin
      wb_seen_r <= wb_seen_r + (WB_COUNT_W + 1)'($countones(walk_wb_done));
    end
  end

  a_walk_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_busy != '0 |-> state_r inside {ST_INIT, ST_RUN});
  a_limits_whole_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep && in_window |-> restrict_on_r);
  a_limits_before_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_start && sweep |-> $past(
      restrict_on_r, START_DELAY
  ));
  a_plan_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_window && $past(
      in_window
  ) |-> $stable(
      plan_place
  ) && $stable(
      plan_restrict
  ));
  a_wb_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_r.busy && !wb_seen_r[WB_COUNT_W] |-> status_r.wb_count == wb_seen_r[WB_COUNT_W-1:0]);

  // A restore writes every tag of its way before the sweep, and the sweep before the swap.
  logic init_ran_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_ran_r <= 1'b0;
    end else if ((state_r == ST_IDLE) && i_start) begin
      init_ran_r <= 1'b0;
    end else if ((state_r == ST_INIT) && (walk_busy == '0)) begin
      init_ran_r <= 1'b1;
    end
  end

  a_restore_init_before_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hold && (cmd_r.kind == MCMD_RESTORE) |-> init_ran_r);
  a_init_only_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_INIT |-> cmd_r.kind == MCMD_RESTORE);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_op_checks
    a_tinit_in_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_iop_valid[b] |-> (o_iop[b].op == OP_TINIT) == (state_r == ST_INIT));
  end

  // A retired way is a legal place for no partition while its sweep runs.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_retire_checks
    for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part
      a_retired_way_swept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (cmd_r.kind == MCMD_RETIRE) && cmd_r.banks[b] && in_window |->
          !plan_place[b][p].ways[cmd_r.way]);
    end
  end
`endif

endmodule
