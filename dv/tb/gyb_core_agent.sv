// Core agent: AXI4 master replaying one port's transaction queue and checking every response.
module gyb_core_agent
  import gyb_pkg::*;
  import gyb_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // WRITE ADDRESS
    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [S_ID_W-1:0] o_awid,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [       7:0] o_awlen,
    output logic [       2:0] o_awsize,
    output logic [       1:0] o_awburst,
    output logic              o_awlock,
    output logic [       3:0] o_awcache,
    output logic [       2:0] o_awprot,
    output logic [USER_W-1:0] o_awuser,

    // WRITE DATA
    output logic                o_wvalid,
    input  logic                i_wready,
    output logic [S_DATA_W-1:0] o_wdata,
    output logic [S_STRB_W-1:0] o_wstrb,
    output logic                o_wlast,

    // WRITE RESPONSE
    input  logic              i_bvalid,
    output logic              o_bready,
    input  logic [S_ID_W-1:0] i_bid,
    input  logic [       1:0] i_bresp,
    input  logic              i_buser,

    // READ ADDRESS
    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [S_ID_W-1:0] o_arid,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [       7:0] o_arlen,
    output logic [       2:0] o_arsize,
    output logic [       1:0] o_arburst,
    output logic              o_arlock,
    output logic [       3:0] o_arcache,
    output logic [       2:0] o_arprot,
    output logic [USER_W-1:0] o_aruser,

    // READ DATA
    input  logic                i_rvalid,
    output logic                o_rready,
    input  logic [  S_ID_W-1:0] i_rid,
    input  logic [S_DATA_W-1:0] i_rdata,
    input  logic [         1:0] i_rresp,
    input  logic                i_rlast,
    input  logic                i_ruser
);

  localparam int unsigned NUM_IDS = 1 << S_ID_W;

  gyb_axi_txn  cur;  // address being presented
  gyb_axi_txn  rd_out                                        [NUM_IDS] [$];
  gyb_axi_txn  b_out                                         [NUM_IDS] [$];
  gyb_axi_txn  w_q                                           [      $];
  gyb_axi_txn  mid_line;  // read burst stopped inside a line
  int unsigned w_beat;
  int          next;
  int unsigned gap;
  int unsigned since_reset;
  int unsigned w_since_reset;
  bit          ar_pres;
  bit          aw_pres;
  bit          w_pres;
  gyb_rng      rng_issue;
  gyb_rng      rng_w;
  gyb_rng      rng_r;
  gyb_rng      rng_b;

  bit          txn_trace = $test$plusargs("TXN_TRACE");

  // First queued burst whose partition is below its limit, -1 when none
  function automatic int next_index();
    int unsigned limit;
    foreach (port_q[PORT][k]) begin
      limit = port_part_max_out[PORT][port_q[PORT][k].part];
      if (limit == 0 || port_part_out[PORT][port_q[PORT][k].part] < limit) return k;
    end
    return -1;
  endfunction

  function automatic void finish_txn(gyb_axi_txn t);
    if (txn_trace) tb_info($sformatf("done %s resp %0d %s", t.describe(), t.resp[0], t.outcome()));
    t.done   = 1'b1;
    t.t_done = cycle;
    if (port_outstanding[PORT] > 0) port_outstanding[PORT]--;
    if (port_part_out[PORT][t.part] > 0) port_part_out[PORT][t.part]--;
    if (port_keep_log[PORT]) port_log[PORT].push_back(t);
  endfunction

  function automatic void check_init_window(string what);
    if (since_reset < INIT_CYCLES)
      tb_error($sformatf("port%0d %s accepted %0d cycles after reset", PORT, what, since_reset));
  endfunction

  // ADDRESS ISSUE
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_arvalid <= 1'b0;
      o_awvalid <= 1'b0;
      ar_pres = 1'b0;
      aw_pres = 1'b0;
      cur = null;
      foreach (rd_out[i]) rd_out[i].delete();
      foreach (b_out[i]) b_out[i].delete();
      port_outstanding[PORT] = 0;
      foreach (port_part_out[PORT][q]) port_part_out[PORT][q] = 0;
      gap = 0;
      since_reset = 0;
      rng_issue = new(port_seed[PORT] ^ 64'h11);
    end else begin
      if (ar_pres && i_arready) begin
        check_init_window("AR");
        cur.t_accept = cycle;
        cur.accepted = 1'b1;
        if (txn_trace) tb_info({"accept ", cur.describe()});
        ref_model.read_begin(cur, cycle);
        ref_model.predict_txn(cur);
        rd_out[cur.id].push_back(cur);
        ar_pres = 1'b0;
        cur = null;
      end
      if (aw_pres && i_awready) begin
        check_init_window("AW");
        cur.t_accept = cycle;
        cur.accepted = 1'b1;
        if (txn_trace) begin
          tb_info({"accept ", cur.describe()});
          foreach (cur.wdata[k])
          tb_info($sformatf("  W%0d %032h strb %04h", k, cur.wdata[k], cur.wstrb[k]));
        end
        ref_model.write_begin(cur);
        ref_model.predict_txn(cur);
        b_out[cur.id].push_back(cur);
        aw_pres = 1'b0;
        cur = null;
      end

      next = next_index();
      if (cur == null && next >= 0 && port_outstanding[PORT] < port_max_out[PORT]
          && !(port_ordered[PORT] && w_q.size() > 0) && !(port_sep_ar_w[PORT] &&
          !port_q[PORT][next].is_write && (o_wvalid || cycle % 2 != 0))) begin
        if (gap < port_q[PORT][next].delay) begin
          gap++;
        end else begin
          gap = 0;
          cur = port_q[PORT][next];
          port_q[PORT].delete(next);
          port_part_out[PORT][cur.part]++;
          cur.t_issue = cycle;
          cur.port = PORT;
          cur.seq = port_seq[PORT]++;
          cur.expect_err = cur.is_bad();
          cur.compute_lines();
          port_outstanding[PORT]++;
          if (cur.is_write) begin
            aw_pres = 1'b1;
            w_q.push_back(cur);
          end else begin
            ar_pres = 1'b1;
          end
        end
      end

      o_arvalid <= ar_pres;
      o_awvalid <= aw_pres;
      if (cur != null) begin
        o_arid <= cur.id;
        o_araddr <= cur.addr;
        o_arlen <= cur.len;
        o_arsize <= cur.size;
        o_arburst <= cur.burst;
        o_arlock <= cur.lock;
        o_aruser <= cur.part;
        o_awid <= cur.id;
        o_awaddr <= cur.addr;
        o_awlen <= cur.len;
        o_awsize <= cur.size;
        o_awburst <= cur.burst;
        o_awlock <= cur.lock;
        o_awuser <= cur.part;
      end
      since_reset++;
    end
  end

  assign o_arcache = 4'b0011;
  assign o_arprot  = 3'b000;
  assign o_awcache = 4'b0011;
  assign o_awprot  = 3'b000;

  // WRITE DATA
  // Held W data waits for a later burst's acceptance
  function automatic bit w_released(gyb_axi_txn t);
    if (t.w_after == null) return 1'b1;
    return t.w_after.accepted && cycle >= t.w_after.t_accept + t.w_gap;
  endfunction

  // With port_sep_ar_w set, an AR is raised on even cycles while WVALID is low and a beat that
  // completes a write line on odd cycles while ARVALID is low, so the two never meet in one
  // handshake cycle, where the order between them is free.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wvalid <= 1'b0;
      w_pres = 1'b0;
      w_beat = 0;
      w_since_reset = 0;
      w_q.delete();
      rng_w = new(port_seed[PORT] ^ 64'h22);
    end else begin
      if (w_pres && i_wready) begin
        if (w_since_reset < INIT_CYCLES)
          tb_error($sformatf("port%0d W accepted %0d cycles after reset", PORT, w_since_reset));
        w_pres = 1'b0;
        if (w_q[0].ends_line(w_beat)) begin
          if (txn_trace)
            tb_info($sformatf("data of line %0d of %s", w_q[0].beat_line[w_beat], w_q[0].describe()));
          w_q[0].line_data_at[w_q[0].beat_line[w_beat]] = int'(cycle);
          ref_model.write_line_ready(w_q[0], w_q[0].beat_line[w_beat]);
        end
        w_beat++;
        if (w_beat == w_q[0].beats()) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (!w_pres && w_q.size() > 0 && w_released(w_q[0]) && !(port_sep_ar_w[PORT] &&
          w_q[0].ends_line(w_beat) && (o_arvalid || cycle % 2 != 1)) &&
          rng_w.chance(port_wvalid_pct[PORT])) begin
        w_pres = 1'b1;
        o_wdata <= w_q[0].wdata[w_beat];
        o_wstrb <= w_q[0].wstrb[w_beat];
        o_wlast <= (w_beat == w_q[0].beats() - 1);
      end
      o_wvalid <= w_pres;
      w_since_reset++;
    end
  end

  // READ DATA
  always @(posedge i_clk) begin
    gyb_axi_txn t;
    int unsigned i;
    string msg;
    if (!i_rst_n) begin
      o_rready <= 1'b0;
      mid_line = null;
      rng_r = new(port_seed[PORT] ^ 64'h33);
    end else begin
      if (i_rvalid && o_rready) begin
        if (rd_out[i_rid].size() == 0) begin
          tb_error($sformatf("port%0d R beat with id %0d and no read outstanding", PORT, i_rid));
        end else begin
          t = rd_out[i_rid][0];
          i = t.beats_seen;
          if (mid_line != null && mid_line != t)
            tb_error($sformatf(
                     "port%0d R of id %0d interleaved inside a line of %s",
                     PORT,
                     i_rid,
                     mid_line.describe()
                     ));
          if (i == 0) t.t_first = cycle;
          if (i_rlast != (i == int'(t.len)))
            tb_error($sformatf("%s: RLAST %0d on beat %0d", t.describe(), i_rlast, i));
          msg = ref_model.check_read_beat(t, i, i_rdata, i_rresp);
          if (msg != "") tb_error({t.describe(), ": ", msg});
          if (t.expect_err && i_ruser)
            tb_error($sformatf("%s: RUSER set on a rejected burst", t.describe()));
          if (t.pred_valid && !t.expect_err) begin
            ref_model.outcomes_checked++;
            if (i_ruser != t.pred_hit[t.beat_line[i]])
              tb_error($sformatf(
                       "%s: beat %0d RUSER hit %0d, model %0d",
                       t.describe(),
                       i,
                       i_ruser,
                       t.pred_hit[t.beat_line[i]]
                       ));
          end
          t.resp.push_back(i_rresp);
          t.ruser.push_back(i_ruser);
          t.beats_seen++;
          if (i < t.len && t.beat_line[i+1] == t.beat_line[i]) mid_line = t;
          else mid_line = null;
          if (i >= t.len) begin
            void'(rd_out[i_rid].pop_front());
            finish_txn(t);
          end
        end
      end
      o_rready <= rng_r.chance(port_rready_pct[PORT]);
    end
  end

  // WRITE RESPONSE
  always @(posedge i_clk) begin
    gyb_axi_txn t;
    bit want;
    string msg;
    if (!i_rst_n) begin
      o_bready <= 1'b0;
      rng_b = new(port_seed[PORT] ^ 64'h44);
    end else begin
      if (i_bvalid && o_bready) begin
        if (b_out[i_bid].size() == 0) begin
          tb_error($sformatf("port%0d B with id %0d and no write outstanding", PORT, i_bid));
        end else begin
          t = b_out[i_bid].pop_front();
          foreach (w_q[k]) if (w_q[k] == t) tb_error({t.describe(), ": B before its last W beat"});
          if (t.expect_err) begin
            if (i_bresp != 2'b10)
              tb_error($sformatf("%s: BRESP %0d, expected SLVERR", t.describe(), i_bresp));
            if (i_buser) tb_error({t.describe(), ": BUSER set on a rejected burst"});
          end else begin
            msg = ref_model.check_write_resp(t, i_bresp);
            if (msg != "") tb_error({t.describe(), ": ", msg});
          end
          if (t.pred_valid && !t.expect_err) begin
            want = 1'b1;
            foreach (t.pred_hit[k]) want &= t.pred_hit[k];
            ref_model.outcomes_checked++;
            if (i_buser != want)
              tb_error($sformatf("%s: BUSER %0d, model %0d", t.describe(), i_buser, want));
          end
          t.buser = i_buser;
          t.resp.push_back(i_bresp);
          t.t_first = cycle;
          ref_model.write_end(t, i_bresp, cycle);
          finish_txn(t);
        end
      end
      o_bready <= rng_b.chance(port_bready_pct[PORT]);
    end
  end

  // RESPONSE WATCHDOG
  always @(posedge i_clk) begin
    if (i_rst_n && cycle % 1024 == 0) begin
      /*verilator unroll_disable*/ for (int k = 0; k < NUM_IDS; k++) begin
        if (rd_out[k].size() > 0 && !rd_out[k][0].stalled && cycle - rd_out[k][0].t_accept > rsp_timeout) begin
          rd_out[k][0].stalled = 1'b1;
          tb_error({rd_out[k][0].describe(), ": no response"});
        end
        if (b_out[k].size() > 0 && !b_out[k][0].stalled && cycle - b_out[k][0].t_accept > rsp_timeout) begin
          b_out[k][0].stalled = 1'b1;
          tb_error({b_out[k][0].describe(), ": no response"});
        end
      end
    end
  end
endmodule
