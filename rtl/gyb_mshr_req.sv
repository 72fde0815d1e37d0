// Allocation requests of the four banks: line CAM, grants under the reservations, answers.
module gyb_mshr_req
  import gyb_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic       [NUM_PARTS-1:0][MSHR_W-1:0] i_mshr_rsv,
    input  logic       [NUM_PARTS-1:0][  WB_W-1:0] i_wb_rsv,
    input  logic       [NUM_BANKS-1:0]             i_alloc_valid,
    input  alloc_req_t [NUM_BANKS-1:0]             i_alloc,
    input  logic       [ NUM_MSHR-1:0]             i_busy,
    input  logic       [ NUM_MSHR-1:0]             i_fresh,
    input  logic       [NUM_BANKS-1:0]             i_fresh_valid,
    input  line_addr_t [NUM_BANKS-1:0]             i_fresh_addr,
    input  mshr_ref_t  [NUM_BANKS-1:0]             i_fresh_ref,
    input  logic       [ NUM_MSHR-1:0]             i_free,
    input  logic       [ NUM_MSHR-1:0]             i_held,
    input  line_addr_t [ NUM_MSHR-1:0]             i_addr,
    input  part_t      [ NUM_MSHR-1:0]             i_part,
    input  gen_t       [ NUM_MSHR-1:0]             i_gen,
    input  logic       [ NUM_MSHR-1:0][(1<<GEN_W)-1:0] i_orphan,
    input  logic       [ NUM_MSHR-1:0]             i_unusable,
    input  logic                                   i_release,
    input  part_t                                  i_release_part,
    input  logic       [   NUM_WB-1:0]             i_wb_free,
    output logic       [NUM_BANKS-1:0]             o_grant,
    output mshr_idx_t  [NUM_BANKS-1:0]             o_grant_idx,
    output gen_t       [NUM_BANKS-1:0]             o_grant_gen,
    output mshr_idx_t  [          3:0]             o_cand,
    output gen_t       [          3:0]             o_cand_gen,
    output logic       [          3:0]             o_take,
    output bank_t      [          3:0]             o_take_bank,
    output logic       [NUM_BANKS-1:0]             o_ans_valid,
    output alloc_ans_t [NUM_BANKS-1:0]             o_ans,
    output logic       [NUM_BANKS-1:0]             o_wb_open_valid,
    output wb_open_t   [NUM_BANKS-1:0]             o_wb_open,
    output logic       [NUM_BANKS-1:0]             o_wb_dep_valid,
    output wb_rd_dep_t [NUM_BANKS-1:0]             o_wb_dep
);

  // LINE CAM
  // Each entry compares only against the request of its own bank, because the bank is part of
  // the line address. An entry being released is still in the CAM. An entry granted in the last
  // cycle has not copied its line yet; it is the one its bank granted, so its bank's previous
  // request stands for it. A request whose victim is pending looks up the victim's line, which
  // its way holds for the MSHR that owns it.
  logic       [ NUM_MSHR-1:0][NUM_BANKS-1:0] entry_bank;
  logic       [ NUM_MSHR-1:0]                cam_match;
  logic       [NUM_BANKS-1:0]                fresh_match;
  logic       [NUM_BANKS-1:0]                cam_hit;
  mshr_ref_t  [NUM_BANKS-1:0]                hit_ref;
  line_addr_t [NUM_BANKS-1:0]                key;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      key[b] = (i_alloc[b].kind == ALLOC_VICPEND) ? i_alloc[b].victim_addr : i_alloc[b].addr;
      fresh_match[b] = i_alloc_valid[b] && i_fresh_valid[b] && (i_fresh_addr[b] == key[b]);
    end
    for (int i = 0; i < NUM_MSHR; i++) begin
      logic [LINE_ADDR_W-1:BANK_W] req_tag;
      logic                        req_valid;
      req_tag   = '0;
      req_valid = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        entry_bank[i][b] = line_bank(i_addr[i]) == bank_t'(b);
        req_tag   = req_tag | ({TAG_W{entry_bank[i][b]}} & key[b][LINE_ADDR_W-1:BANK_W]);
        req_valid = req_valid | (entry_bank[i][b] & i_alloc_valid[b]);
      end
      cam_match[i] = i_busy[i] && !i_fresh[i] && req_valid
                     && (i_addr[i][LINE_ADDR_W-1:BANK_W] == req_tag);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      cam_hit[b] = fresh_match[b];
      hit_ref[b] = {$bits(mshr_ref_t){fresh_match[b]}} & i_fresh_ref[b];
      for (int i = 0; i < NUM_MSHR; i++) begin
        cam_hit[b] = cam_hit[b] | (cam_match[i] & entry_bank[i][b]);
        hit_ref[b] = hit_ref[b] | ({$bits(mshr_ref_t){cam_match[i] & entry_bank[i][b]}}
                                   & {mshr_idx_t'(i), i_gen[i]});
      end
    end
  end

  // REQUEST DECODE
  logic      [NUM_BANKS-1:0] want;
  logic      [NUM_BANKS-1:0] need_mshr;
  logic      [NUM_BANKS-1:0] need_wb;
  logic      [NUM_BANKS-1:0] maint;
  logic      [NUM_BANKS-1:0] park;
  logic      [NUM_BANKS-1:0] refuse_error;
  logic      [NUM_PARTS-1:0] refuse;

  // Whether a request needs an MSHR or a writeback entry does not depend on the CAM, so the
  // allocation judges it while the CAM compares; only want waits for the CAM.
  // A maintenance writeback arrives as a full-line request that is not a write. Only it may
  // take the writeback entry kept for maintenance. A read of a partition that the allocation
  // flags as refused is answered with an error.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      want[b]         = 1'b0;
      need_mshr[b]    = 1'b0;
      need_wb[b]      = 1'b0;
      maint[b]        = i_alloc[b].kind == ALLOC_FULLW && !i_alloc[b].is_write;
      park[b]         = 1'b0;
      refuse_error[b] = 1'b0;
      case (i_alloc[b].kind)
        ALLOC_MISS, ALLOC_BYPASS_RD: begin
          park[b]         = cam_hit[b];
          refuse_error[b] = !cam_hit[b] && refuse[i_alloc[b].part];
          want[b]         = !cam_hit[b] && !refuse[i_alloc[b].part];
          need_mshr[b]    = 1'b1;
          need_wb[b]      = i_alloc[b].kind == ALLOC_MISS && i_alloc[b].need_wb;
        end
        ALLOC_FULLW: begin
          park[b]    = cam_hit[b];
          want[b]    = !cam_hit[b];
          need_wb[b] = i_alloc[b].need_wb;
        end
        ALLOC_BYPASS_WR: begin
          want[b]    = 1'b1;
          need_wb[b] = 1'b1;
        end
        ALLOC_SECONDARY: begin
          park[b] = cam_hit[b];
        end
        ALLOC_VICPEND: begin
          park[b] = cam_hit[b];
        end
        default: ;
      endcase
      want[b] = want[b] && i_alloc_valid[b];
    end
  end

  // ALLOCATION
  logic      [NUM_BANKS-1:0]      grant;
  mshr_idx_t [NUM_BANKS-1:0]      grant_mshr;
  logic      [NUM_BANKS-1:0][1:0] grant_pick;
  mshr_idx_t [          3:0]      mshr_cand;
  gen_t      [          3:0]      cand_gen;
  wb_idx_t   [NUM_BANKS-1:0]      grant_wb;
  logic      [NUM_BANKS-1:0]      wb_we;
  part_t     [NUM_BANKS-1:0]      req_part;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) req_part[b] = i_alloc[b].part;
  end

  gyb_mshr_alloc u_alloc (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mshr_rsv         (i_mshr_rsv),
      .i_wb_rsv           (i_wb_rsv),
      .i_req_valid        (want),
      .i_need_mshr        (need_mshr),
      .i_need_wb          (need_wb),
      .i_maint            (maint),
      .i_part             (req_part),
      .i_mshr_free        (i_free),
      .i_mshr_unusable    (i_unusable),
      .i_mshr_release     (i_release),
      .i_mshr_release_part(i_release_part),
      .i_mshr_busy        (i_held),
      .i_mshr_part        (i_part),
      .i_wb_free          (i_wb_free),
      .o_refuse           (refuse),
      .o_grant            (grant),
      .o_mshr_idx         (grant_mshr),
      .o_mshr_pick        (grant_pick),
      .o_mshr_cand        (mshr_cand),
      .o_take             (o_take),
      .o_take_bank        (o_take_bank),
      .o_wb_idx           (grant_wb)
  );

  assign o_grant = want & grant & need_mshr;
  assign wb_we   = want & grant & need_wb;

  // Generation of each candidate, ahead of the grant: the one after its current generation
  // that has no orphaned read
  always_comb begin
    for (int j = 0; j < 4; j++) begin
      gen_t                  gen;
      logic [(1<<GEN_W)-1:0] orphan;
      logic                  found;
      gen    = '0;
      orphan = '0;
      for (int i = 0; i < NUM_MSHR; i++) begin
        logic hit;
        hit    = mshr_cand[j] == mshr_idx_t'(i);
        gen    = gen | ({GEN_W{hit}} & i_gen[i]);
        orphan = orphan | ({(1 << GEN_W) {hit}} & i_orphan[i]);
      end
      found       = 1'b0;
      cand_gen[j] = gen;
      for (int s = 1; s <= (1 << GEN_W); s++) begin
        gen_t g;
        g = gen + gen_t'(s);
        if (!found && !orphan[g]) begin
          found       = 1'b1;
          cand_gen[j] = g;
        end
      end
    end
  end

  // ANSWERS
  logic       [NUM_BANKS-1:0] ans_valid_r;
  alloc_ans_t [NUM_BANKS-1:0] ans_r;
  alloc_ans_t [NUM_BANKS-1:0] ans_nxt;
  logic       [NUM_BANKS-1:0] wb_open_valid_r;
  wb_open_t   [NUM_BANKS-1:0] wb_open_r;
  wb_open_t   [NUM_BANKS-1:0] wb_open_nxt;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic bypass_write;
      bypass_write = i_alloc[b].kind == ALLOC_BYPASS_WR;
      ans_nxt[b]   = '0;
      if (park[b]) begin
        ans_nxt[b].ans  = ANS_PARK;
        ans_nxt[b].mref = hit_ref[b];
      end else if (refuse_error[b]) begin
        ans_nxt[b].ans = ANS_ERROR;
      end else if (want[b] && grant[b]) begin
        ans_nxt[b].ans = ANS_GRANT;
        if (need_mshr[b]) begin
          ans_nxt[b].mref.idx = grant_mshr[b];
          ans_nxt[b].mref.gen = cand_gen[grant_pick[b]];
        end
        ans_nxt[b].wb_valid = need_wb[b];
        ans_nxt[b].wb_idx   = need_wb[b] ? grant_wb[b] : '0;
      end else begin
        ans_nxt[b].ans = ANS_RETRY;
      end
      wb_open_nxt[b].idx     = grant_wb[b];
      wb_open_nxt[b].addr    = bypass_write ? i_alloc[b].addr : i_alloc[b].victim_addr;
      wb_open_nxt[b].charge  = i_alloc[b].part;
      wb_open_nxt[b].partial = bypass_write;
      // The MSHR of the written line, which is older than the write
      wb_open_nxt[b].rd_dep_valid = bypass_write && cam_hit[b];
      wb_open_nxt[b].rd_dep       = hit_ref[b].idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r     <= '0;
      wb_open_valid_r <= '0;
    end else begin
      ans_valid_r     <= i_alloc_valid;
      wb_open_valid_r <= wb_we;
    end
  end

  always_ff @(posedge i_clk) begin
    ans_r     <= ans_nxt;
    wb_open_r <= wb_open_nxt;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) o_grant_gen[b] = cand_gen[grant_pick[b]];
  end

  assign o_grant_idx     = grant_mshr;
  assign o_cand          = mshr_cand;
  assign o_cand_gen      = cand_gen;
  assign o_ans_valid     = ans_valid_r;
  assign o_ans           = ans_r;
  assign o_wb_open_valid = wb_open_valid_r;
  assign o_wb_open       = wb_open_r;

  // VICTIM LINE MATCH
  // A dirty victim's writeback must wait behind a read of its line. Such a read exists only
  // where one line is cached through two set mappings, but the write would otherwise race it at
  // DRAM. The victim's line is matched in the cycle after the grant, from the registered open,
  // so that the allocation path carries no second CAM. The bank's request of the grant cycle
  // took no MSHR of that line, and an entry granted then still shows its old line, so it is left
  // out. The buffer takes the answer no later than the victim's data.
  logic      [ NUM_MSHR-1:0] vic_match;
  logic      [NUM_BANKS-1:0] vic_hit;
  mshr_idx_t [NUM_BANKS-1:0] vic_idx;
  logic      [NUM_BANKS-1:0] wb_dep_valid_r;
  wb_rd_dep_t [NUM_BANKS-1:0] wb_dep_r;

  always_comb begin
    for (int i = 0; i < NUM_MSHR; i++) begin
      logic [LINE_ADDR_W-1:BANK_W] vic_tag;
      logic                        vic_valid;
      vic_tag   = '0;
      vic_valid = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        vic_tag   = vic_tag | ({TAG_W{entry_bank[i][b]}} & wb_open_r[b].addr[LINE_ADDR_W-1:BANK_W]);
        vic_valid = vic_valid | (entry_bank[i][b] & wb_open_valid_r[b] & !wb_open_r[b].partial);
      end
      vic_match[i] = i_busy[i] && !i_fresh[i] && vic_valid
                     && (i_addr[i][LINE_ADDR_W-1:BANK_W] == vic_tag);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      vic_hit[b] = 1'b0;
      vic_idx[b] = '0;
      for (int i = 0; i < NUM_MSHR; i++) begin
        vic_hit[b] = vic_hit[b] | (vic_match[i] & entry_bank[i][b]);
        vic_idx[b] = vic_idx[b] | ({MSHR_W{vic_match[i] & entry_bank[i][b]}} & mshr_idx_t'(i));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_dep_valid_r <= '0;
    end else begin
      wb_dep_valid_r <= vic_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wb_dep_r[b].idx  <= wb_open_r[b].idx;
      wb_dep_r[b].mshr <= vic_idx[b];
    end
  end

  assign o_wb_dep_valid = wb_dep_valid_r;
  assign o_wb_dep       = wb_dep_r;

`ifndef SYNTHESIS
  // ASSERTIONS
  // A request in the last reset cycle gets no answer, because its bank was reset with it
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_ans_valid == $past(
      i_alloc_valid
  ));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_grant_new_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grant[b] |-> !cam_hit[b]);

    a_alloc_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid[b] |-> line_bank(
        i_alloc[b].addr
    ) == bank_t'(b));
  end

  // An error answer only for a read that no grant could serve: no MSHR that the allocation may
  // offer is usable, or its partition has no reservation and the usable MSHRs do not exceed the
  // sum of the reservations. The allocation offers entries usable in this cycle and the last,
  // under the reservations of the last cycle.
  logic        [ NUM_MSHR-1:0]             unusable_seen_r;
  logic        [NUM_PARTS-1:0][MSHR_W-1:0] rsv_seen_r;
  int unsigned                             usable_seen;
  int unsigned                             rsv_seen_sum;

  always_ff @(posedge i_clk) begin
    unusable_seen_r <= i_unusable;
    rsv_seen_r      <= i_mshr_rsv;
  end

  always_comb begin
    usable_seen  = $countones(~(i_unusable | unusable_seen_r));
    rsv_seen_sum = 0;
    for (int p = 0; p < NUM_PARTS; p++) rsv_seen_sum += int'(rsv_seen_r[p]);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_refuse
    a_refuse_rule :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid[b] && ans_nxt[b].ans == ANS_ERROR
      |-> (i_alloc[b].kind inside {ALLOC_MISS, ALLOC_BYPASS_RD})
          && (usable_seen == 0
              || (rsv_seen_r[i_alloc[b].part] == '0 && usable_seen <= rsv_seen_sum)));
  end
`endif

endmodule
