// LPDDR5 controller model: AXI4 slave with latency, reordering, faults and its own memory.
module gyb_dram_model
  import gyb_pkg::*;
  import gyb_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // WRITE ADDRESS
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [M_ID_W-1:0] i_awid,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic [       7:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic [USER_W-1:0] i_awuser,

    // WRITE DATA
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [M_DATA_W-1:0] i_wdata,
    input  logic [M_STRB_W-1:0] i_wstrb,
    input  logic                i_wlast,
    input  logic                i_wuser,

    // WRITE RESPONSE
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [M_ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp,

    // READ ADDRESS
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [M_ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    input  logic [USER_W-1:0] i_aruser,

    // READ DATA
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [  M_ID_W-1:0] o_rid,
    output logic [M_DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast,
    output logic                o_ruser
);

  localparam int unsigned LINE_BEATS = LINE_BYTES / (M_DATA_W / 8);

  gyb_dram_req                rd_q                                 [$];
  gyb_dram_req                aw_q                                 [$];
  gyb_dram_req                wr_q                                 [$];  // data complete, B pending
  gyb_dram_req                r_cur;
  gyb_dram_req                b_cur;
  bit          [M_DATA_W-1:0] w_data                               [$];
  bit          [M_STRB_W-1:0] w_strb                               [$];
  bit                         w_user                               [$];
  bit                         w_last                               [$];
  gyb_rng                     rng = new(64'd1);
  bit                         trace = $test$plusargs("DRAM_TRACE");

  function automatic bit [M_DATA_W-1:0] read_word(bit [DRAM_WORD_W-1:0] w);
    if (!dram_mem.exists(w)) dram_mem[w] = dram_init_word(w);
    return dram_mem[w];
  endfunction

  function automatic int unsigned latency();
    return cycle + rng.range(dram_lat_min, dram_lat_max);
  endfunction

  function automatic bit fault(int unsigned pm, bit [USER_W-1:0] user);
    if (pm == 0) return 1'b0;
    if (dram_faults_spare_predicted && ref_model.predict[user]) return 1'b0;
    return rng.below(1000) < pm;
  endfunction

  function automatic void check_shape(string what, bit [ADDR_W-1:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    if (len != 8'(LINE_BEATS - 1) || size != 3'd5 || burst != 2'b01 || addr[OFFSET_W-1:0] != '0)
      tb_error($sformatf(
               "DRAM %s addr %010h len %0d size %0d burst %0d is not one aligned line",
               what,
               addr,
               len,
               size,
               burst
               ));
  endfunction

  function automatic void count_outstanding();
    dram_rd_out = 0;
    foreach (rd_q[k]) if (!rd_q[k].drop && !rd_q[k].late) dram_rd_out++;
    dram_wr_out = 0;
    foreach (aw_q[k]) dram_wr_out++;
    foreach (wr_q[k]) if (!wr_q[k].drop && !wr_q[k].late) dram_wr_out++;
    if (dram_rd_out > dram_rd_out_max) dram_rd_out_max = dram_rd_out;
    if (dram_wr_out > dram_wr_out_max) dram_wr_out_max = dram_wr_out;
  endfunction

  function automatic void accept_ar();
    gyb_dram_req e;
    e = new();
    e.id = i_arid;
    e.addr = i_araddr;
    e.len = i_arlen;
    e.user = i_aruser;
    check_shape("AR", i_araddr, i_arlen, i_arsize, i_arburst);
    foreach (rd_q[k]) begin
      if (rd_q[k].drop || rd_q[k].late) continue;
      if (rd_q[k].id == e.id) tb_error($sformatf("DRAM AR id %0h reused while outstanding", e.id));
      if (rd_q[k].line() == e.line())
        tb_error($sformatf("DRAM second read of line %010h in flight", i_araddr));
    end
    foreach (aw_q[k])
    if (aw_q[k].line() == e.line())
      tb_error($sformatf("DRAM read of line %010h while its write is in flight", i_araddr));
    foreach (wr_q[k])
    if (!wr_q[k].drop && wr_q[k].line() == e.line())
      tb_error($sformatf("DRAM read of line %010h while its write is in flight", i_araddr));

    e.resp = 2'b00;
    if (dram_err_rd_line.exists(e.line())) begin
      dram_err_rd_line.delete(e.line());
      e.resp = 2'b10;
    end else if (fault(dram_slverr_pm, e.user)) begin
      e.resp = 2'b10;
    end else if (fault(dram_decerr_pm, e.user)) begin
      e.resp = 2'b11;
    end
    if (dram_drop_rd_mshr[e.id[MSHR_W-1:0]]) begin
      if (dram_late_rd_mshr) e.late = 1'b1;
      else e.drop = 1'b1;
    end else if (dram_drop_rd_line.exists(e.line())) begin
      dram_drop_rd_line.delete(e.line());
      e.drop = 1'b1;
    end else if (dram_late_rd_line.exists(e.line())) begin
      dram_late_rd_line.delete(e.line());
      e.late = 1'b1;
    end else if (fault(dram_drop_rd_pm, e.user)) begin
      e.drop = 1'b1;
    end else if (fault(dram_late_rd_pm, e.user)) begin
      e.late = 1'b1;
    end
    /*verilator unroll_disable*/ for (int unsigned i = 0; i <= e.len; i++) e.beat_resp.push_back(e.resp);
    if (dram_err_rd_beat1_line.exists(e.line())) begin
      dram_err_rd_beat1_line.delete(e.line());
      e.beat_resp[e.len] = 2'b10;
    end
    if (e.beat_resp[e.len] != 2'b00 || e.drop || e.late) ref_model.mark_line_err(e.line());

    // Data is taken at AR; a late response carries inverted data so that it cannot pass as good
    /*verilator unroll_disable*/ for (int unsigned i = 0; i <= e.len; i++) begin
      e.data.push_back(e.late ? ~read_word(e.word(i)) : read_word(e.word(i)));
      e.poison.push_back(dram_poison.exists(e.word(i)) ? dram_poison[e.word(i)] : 1'b0);
    end
    foreach (e.poison[k]) if (e.poison[k]) ref_model.mark_line_err(e.line());
    e.ready_at = latency() + (e.late ? dram_late_cycles : 0);
    rd_q.push_back(e);
    dram_rd_count++;
    if (trace)
      tb_info(
          $sformatf(
          "DRAM read %010h id %0h resp %0d drop %0d late %0d", e.addr, e.id, e.resp, e.drop, e.late
          ));
  endfunction

  function automatic void accept_aw();
    gyb_dram_req e;
    e = new();
    e.is_write = 1'b1;
    e.id = i_awid;
    e.addr = i_awaddr;
    e.len = i_awlen;
    e.user = i_awuser;
    check_shape("AW", i_awaddr, i_awlen, i_awsize, i_awburst);
    foreach (aw_q[k]) begin
      if (aw_q[k].id == e.id) tb_error($sformatf("DRAM AW id %0h reused while outstanding", e.id));
      if (aw_q[k].line() == e.line())
        tb_error($sformatf("DRAM second write of line %010h in flight", i_awaddr));
    end
    foreach (wr_q[k]) begin
      if (wr_q[k].drop) continue;
      if (wr_q[k].id == e.id) tb_error($sformatf("DRAM AW id %0h reused while outstanding", e.id));
      if (wr_q[k].line() == e.line())
        tb_error($sformatf("DRAM second write of line %010h in flight", i_awaddr));
    end
    if (dram_check_wr_rd) begin
      foreach (rd_q[k])
      if (!rd_q[k].drop && !rd_q[k].late && rd_q[k].line() == e.line())
        tb_error($sformatf("DRAM write of line %010h while its read is in flight", i_awaddr));
      if (i_arvalid && !o_arready && i_araddr[ADDR_W-1:OFFSET_W] == e.line())
        tb_error($sformatf("DRAM write of line %010h while its read waits for ARREADY", i_awaddr));
    end
    aw_q.push_back(e);
    dram_wr_count++;
    audit_dram_write(e.line());
  endfunction

  function automatic void apply_write(gyb_dram_req e);
    bit [DRAM_WORD_W-1:0] w;
    bit [M_DATA_W-1:0] d;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i <= e.len; i++) begin
      w = e.word(i);
      d = read_word(w);
      /*verilator unroll_disable*/ for (int unsigned b = 0; b < M_STRB_W; b++)
      if (e.strb[i][b]) d[8*b+:8] = e.data[i][8*b+:8];
      dram_mem[w] = d;
      dram_poison[w] = e.poison[i];
    end
    e.applied = 1'b1;
    if (trace) tb_info($sformatf("DRAM write %010h id %0h applied", e.addr, e.id));
  endfunction

  // Pair the oldest AW with its W beats
  function automatic void match_writes();
    gyb_dram_req e;
    int last_at;
    while (aw_q.size() > 0) begin
      last_at = -1;
      foreach (w_last[k]) if (last_at < 0 && w_last[k]) last_at = k;
      if (last_at < 0) return;
      e = aw_q.pop_front();
      if (last_at != int'(e.len))
        tb_error($sformatf("DRAM WLAST on beat %0d of a %0d-beat write", last_at, e.len + 1));
      /*verilator unroll_disable*/ for (int k = 0; k <= last_at; k++) begin
        e.data.push_back(w_data.pop_front());
        e.strb.push_back(w_strb.pop_front());
        e.poison.push_back(w_user.pop_front());
        void'(w_last.pop_front());
      end
      foreach (e.poison[k])
      if (e.poison[k] && !dram_allow_poison)
        tb_error($sformatf("DRAM write of line %010h carries poison", e.addr));
      e.resp = 2'b00;
      if (dram_drop_wr_line.exists(e.line())) begin
        dram_drop_wr_line.delete(e.line());
        e.drop = 1'b1;
      end else if (dram_late_wr_line.exists(e.line())) begin
        dram_late_wr_line.delete(e.line());
        e.late = 1'b1;
      end else if (fault(dram_drop_wr_pm, e.user)) begin
        e.drop = 1'b1;
      end else if (fault(dram_late_wr_pm, e.user)) begin
        e.late = 1'b1;
      end else if (fault(dram_wr_err_pm, e.user)) begin
        e.resp = 2'b10;
      end else if (dram_err_wr_line.exists(e.line())) begin
        dram_err_wr_line.delete(e.line());
        e.resp = dram_wr_err_resp;
      end else if (dram_wr_err_part_pm[e.user] != 0 &&
                   rng.below(1000) < dram_wr_err_part_pm[e.user]) begin
        e.resp = dram_wr_err_resp;
      end
      if (e.drop || e.late || e.resp != 2'b00) ref_model.mark_line_unknown(e.line());
      if (!e.drop && !e.late && e.resp == 2'b00) apply_write(e);
      e.ready_at = (dram_b_lat != 0 ? cycle + dram_b_lat : latency()) +
          (e.late ? dram_late_cycles : 0);
      wr_q.push_back(e);
    end
  endfunction

  // Oldest-of-its-ID entries that are due
  function automatic gyb_dram_req pick(ref gyb_dram_req q[$], input gyb_dram_req current);
    gyb_dram_req cand[$];
    bit older_same_id;
    if (current != null && !dram_interleave) return current;
    foreach (q[k]) begin
      if (q[k].drop || q[k].ready_at > cycle) continue;
      older_same_id = 1'b0;
      /*verilator unroll_disable*/ for (int j = 0; j < k; j++)
      if (!q[j].drop && q[j].id == q[k].id) older_same_id = 1'b1;
      if (older_same_id) continue;
      cand.push_back(q[k]);
      if (!dram_reorder) break;
    end
    if (cand.size() == 0) return null;
    return cand[rng.below(cand.size())];
  endfunction

  function automatic void remove(ref gyb_dram_req q[$], input gyb_dram_req e);
    foreach (q[k])
    if (q[k] == e) begin
      q.delete(k);
      return;
    end
  endfunction

  // READY
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
    end else begin
      if (i_arvalid && o_arready && dram_ar_gap > dram_ar_hold) dram_ar_hold = dram_ar_gap;
      o_arready <= rng.chance(dram_ready_pct) && dram_ar_hold == 0;
      if (dram_ar_hold != 0) dram_ar_hold--;
      o_awready <= rng.chance(dram_ready_pct);
      o_wready  <= rng.chance(dram_ready_pct);
    end
  end

  // REQUESTS AND RESPONSES
  always @(posedge i_clk) begin
    gyb_dram_req e;
    if (!i_rst_n) begin
      rd_q.delete();
      aw_q.delete();
      wr_q.delete();
      w_data.delete();
      w_strb.delete();
      w_user.delete();
      w_last.delete();
      r_cur = null;
      b_cur = null;
      o_rvalid <= 1'b0;
      o_bvalid <= 1'b0;
      rng = new(dram_seed);
    end else begin
      if (i_arvalid && o_arready) accept_ar();
      if (i_awvalid && o_awready) accept_aw();
      if (i_wvalid && o_wready) begin
        w_data.push_back(i_wdata);
        w_strb.push_back(i_wstrb);
        w_user.push_back(i_wuser);
        w_last.push_back(i_wlast);
      end
      match_writes();

      // R
      if (o_rvalid && i_rready) begin
        r_cur.beat++;
        // A stalled line leaves RVALID low or lets other IDs' beats in before its next beat
        if (r_cur.beat <= r_cur.len && dram_beat_gap_max != 0)
          r_cur.ready_at = cycle + rng.range(dram_beat_gap_min, dram_beat_gap_max);
        if (r_cur.beat > r_cur.len) begin
          remove(rd_q, r_cur);
          dram_r_lines++;
          if (r_cur.late) dram_late_delivered++;
          else if (r_cur.good()) ref_model.line_whole(r_cur.line());
          r_cur = null;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        e = pick(rd_q, r_cur);
        if (r_cur != null && e != r_cur && dram_interleave && r_cur.beat > 0 &&
            r_cur.ready_at <= cycle && rng.chance(50))
          e = r_cur;
        if (e != null && e.ready_at > cycle) e = null;
        if (e != null) begin
          r_cur = e;
          o_rvalid <= 1'b1;
          o_rid <= e.id;
          // AXI gives no order between a read and a write issued before its response
          o_rdata <= (dram_rd_newest && !e.late) ? read_word(e.word(e.beat)) : e.data[e.beat];
          o_rresp <= e.beat_resp[e.beat];
          o_rlast <= (e.beat == int'(e.len));
          o_ruser <= e.poison[e.beat];
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // B
      if (o_bvalid && i_bready) begin
        remove(wr_q, b_cur);
        b_cur = null;
      end
      if (!(o_bvalid && !i_bready)) begin
        e = dram_hold_b ? null : pick(wr_q, null);
        if (e != null) begin
          if (e.late && !e.applied) apply_write(e);
          b_cur = e;
          o_bvalid <= 1'b1;
          o_bid <= e.id;
          o_bresp <= e.resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
      count_outstanding();
      if (dram_rd_out > NUM_MSHR) tb_error($sformatf("DRAM %0d reads in flight", dram_rd_out));
      if (dram_wr_out > NUM_WB) tb_error($sformatf("DRAM %0d writes in flight", dram_wr_out));
    end
  end
endmodule
