// Transaction-level reference model: shadow memory and per-access hit prediction.
class gyb_ref_model;
  // SHADOW MEMORY
  bit [7:0] mem[bit [ADDR_W-1:0]];
  bit [7:0] base_mem[bit [ADDR_W-1:0]];  // DRAM contents at the last reset
  int unsigned busy[bit [ADDR_W-1:0]];
  int unsigned epoch[bit [ADDR_W-1:0]];
  int unsigned changed_at[bit [ADDR_W-1:0]];
  int unsigned changed_by[bit [ADDR_W-1:0]];
  int unsigned epoch_port[bit [ADDR_W+1:0]];  // {port, byte}: write events of one port
  gyb_axi_txn inflight[NUM_PORTS][$];  // accepted writes without B, acceptance order
  // A read passes every own write whose line data was incomplete at its AR. Predicted
  // partitions are held to that order; for others the specification's "may" is checked.
  bit pass_strict_pred = 1'b1;
  bit pass_strict_all;
  bit unknown[bit [ADDR_W-1:0]];
  bit contended[bit [ADDR_W-1:0]];  // writes of two ports overlapped in flight
  int unsigned busy_port[bit [ADDR_W+1:0]];  // {port, byte}
  int last_seq[bit [ADDR_W+1:0]];  // newest applied write of a port, in acceptance order
  // A line leaves err_line when it is whole again, and SLVERR is accepted only from a line in
  // error at the request's acceptance or failing while it is in flight
  bit err_line[bit [LINE_ADDR_W-1:0]];
  int unsigned err_events[bit [LINE_ADDR_W-1:0]];
  longint unsigned lines_healed;

  // PARTITIONS
  bit predict[NUM_PARTS];
  bit [SET_W-1:0] region_base[NUM_PARTS];
  int unsigned region_size[NUM_PARTS];
  bit [NUM_WAYS-1:0] way_mask[NUM_PARTS];
  int pool_part = -1;  // predicted partition holding the pool's mapping, -1 when none
  bit [NUM_WAYS-1:0] retired[NUM_BANKS];

  // CACHE STATE OF PREDICTED REGIONS
  bit [LINE_ADDR_W-1:0] way_line[NUM_BANKS][NUM_SETS][NUM_WAYS];
  bit way_valid[NUM_BANKS][NUM_SETS][NUM_WAYS];
  int unsigned way_owner[NUM_BANKS][NUM_SETS][NUM_WAYS];
  bit [PLRU_W-1:0] plru[NUM_BANKS][NUM_SETS];

  // ERROR STATE OF PREDICTED REGIONS
  localparam bit [1:0] RSP_OKAY = 2'd0;
  localparam bit [1:0] RSP_SLVERR = 2'd1;  // must answer SLVERR
  bit way_dirty[NUM_BANKS][NUM_SETS][NUM_WAYS];
  bit way_poison[NUM_BANKS][NUM_SETS][NUM_WAYS];
  bit line_poison[bit [LINE_ADDR_W-1:0]];  // poisoned in DRAM or on its way there
  bit [SET_W-1:0] lost_idx[NUM_BANKS][$];
  bit [SET_W-1:0] lost_mask[NUM_BANKS][$];
  bit lost_overflow[NUM_BANKS];
  bit [1:0] last_rsp;  // response predicted by the last lookup
  longint unsigned lines_accessed;

  // STATISTICS
  longint unsigned bytes_checked;
  longint unsigned bytes_skipped;
  longint unsigned outcomes_checked;
  longint unsigned predicted_hits;
  longint unsigned predicted_misses;
  longint unsigned reads_passing;  // reads that found an incomplete own write of their bytes
  longint unsigned reads_behind;  // reads that found a complete own write in flight

  function new();
    clear_cache();
  endfunction

  function void clear_cache();
    foreach (way_valid[b, s, w]) way_valid[b][s][w] = 1'b0;
    foreach (plru[b, s]) plru[b][s] = '0;
    foreach (way_dirty[b, s, w]) way_dirty[b][s][w] = 1'b0;
    foreach (way_poison[b, s, w]) way_poison[b][s][w] = 1'b0;
    foreach (lost_idx[b]) lost_clear(b);
    foreach (retired[b]) retired[b] = '0;
  endfunction

  // Cache contents are discarded, so DRAM becomes the reference
  function void on_reset();
    bit [ADDR_W-1:0] a;
    mem.delete();
    busy.delete();
    unknown.delete();
    contended.delete();
    busy_port.delete();
    last_seq.delete();
    base_mem.delete();
    epoch_port.delete();
    changed_by.delete();
    foreach (inflight[p]) inflight[p].delete();
    foreach (dram_mem[k]) begin
      /*verilator unroll_disable*/ for (int unsigned i = 0; i < M_DATA_W / 8; i++) begin
        a = {k, 5'(i)};
        base_mem[a] = dram_mem[k][8*i+:8];
      end
    end
    clear_cache();
    // Holds, records and poison in the cache are gone; DRAM poison is marked again when read
    err_line.delete();
    line_poison.delete();
    foreach (dram_poison[k]) if (dram_poison[k]) line_poison[k[DRAM_WORD_W-1:1]] = 1'b1;
  endfunction

  function bit [7:0] expect_byte(bit [ADDR_W-1:0] a);
    if (mem.exists(a)) return mem[a];
    if (base_mem.exists(a)) return base_mem[a];
    return dram_init_byte(a);
  endfunction

  function void mark_line_err(bit [LINE_ADDR_W-1:0] line);
    err_line[line] = 1'b1;
    err_events[line] = (err_events.exists(line) ? err_events[line] : 0) + 1;
  endfunction

  // Lost write data: the line's bytes are no longer known
  function void mark_line_unknown(bit [LINE_ADDR_W-1:0] line);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) unknown[{line, 6'(i)}] = 1'b1;
    mark_line_err(line);
  endfunction

  // A good refetch or a write of all 64 bytes
  function void line_whole(bit [LINE_ADDR_W-1:0] line);
    if (!err_line.exists(line)) return;
    err_line.delete(line);
    lines_healed++;
  endfunction

  // Error state of every line of a request at its acceptance
  function void capture_err(gyb_axi_txn t);
    t.err_at_accept.delete();
    t.err_events_at_accept.delete();
    foreach (t.lines[k]) begin
      t.err_at_accept.push_back(err_line.exists(t.lines[k]));
      t.err_events_at_accept.push_back(err_events.exists(t.lines[k]) ? err_events[t.lines[k]] : 0);
    end
  endfunction

  // Line request k may answer SLVERR from a DRAM error or a lost write of its line
  function bit line_err_ok(gyb_axi_txn t, int unsigned k);
    bit [LINE_ADDR_W-1:0] line;
    line = t.lines[k];
    if (k >= t.err_at_accept.size()) return 1'b0;
    return t.err_at_accept[k] ||
        (err_events.exists(line) && err_events[line] > t.err_events_at_accept[k]);
  endfunction

  function bit any_line_err(gyb_axi_txn t);
    foreach (t.lines[k]) if (line_err_ok(t, k)) return 1'b1;
    return 1'b0;
  endfunction

  // Returns an empty string when BRESP is as predicted
  function string check_write_resp(gyb_axi_txn t, bit [1:0] resp);
    bit must_any;
    must_any = 1'b0;
    if (t.pred_valid) foreach (t.pred_err[k]) must_any |= (t.pred_err[k] == RSP_SLVERR);
    if (resp == 2'b00 && must_any) return "BRESP OKAY, expected SLVERR (lost line)";
    if (resp == 2'b00) return "";
    if (resp == 2'b10 && (must_any || any_line_err(t))) return "";
    return $sformatf("BRESP %0d, expected OKAY", resp);
  endfunction

  // WRITES
  function void write_begin(gyb_axi_txn t);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    if (t.expect_err) return;
    lines_accessed += t.lines.size();
    capture_err(t);
    audit_slave_write(t);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < t.beats(); i++) begin
      t.beat_bytes(i, lo, hi);
      /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++) begin
        if (t.wstrb[i][a[3:0]]) begin
          // The order between ports is free while both writes are in flight
          if (busy.exists(
                  a
              ) && busy[a] > (busy_port.exists(
                  {2'(t.port), a}
              ) ? busy_port[{2'(t.port), a}] : 0))
            contended[a] = 1'b1;
          busy[a] = (busy.exists(a) ? busy[a] : 0) + 1;
          busy_port[{2'(t.port), a}] = (busy_port.exists({2'(t.port), a}) ?
                                        busy_port[{2'(t.port), a}] : 0) + 1;
          bump_epoch(t.port, a);
        end
      end
    end
    inflight[t.port].push_back(t);
  endfunction

  function void bump_epoch(int unsigned port, bit [ADDR_W-1:0] a);
    epoch[a] = (epoch.exists(a) ? epoch[a] : 0) + 1;
    epoch_port[{2'(port), a}] = (epoch_port.exists({2'(port), a}) ?
                                 epoch_port[{2'(port), a}] : 0) + 1;
  endfunction

  // Write events of every port but this one
  function int unsigned other_epoch(int unsigned port, bit [ADDR_W-1:0] a);
    int unsigned own;
    own = epoch_port.exists({2'(port), a}) ? epoch_port[{2'(port), a}] : 0;
    return epoch_now(a) - own;
  endfunction

  function void write_end(gyb_axi_txn t, bit [1:0] resp, int unsigned now);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit [1:0] line_rsp;
    bit must_any;
    if (t.expect_err) return;
    must_any = 1'b0;
    if (t.pred_valid) foreach (t.pred_err[k]) must_any |= (t.pred_err[k] == RSP_SLVERR);
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < t.beats(); i++) begin
      t.beat_bytes(i, lo, hi);
      line_rsp = t.pred_valid ? t.pred_err[t.beat_line[i]] : RSP_OKAY;
      /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++) begin
        if (t.wstrb[i][a[3:0]]) begin
          if (busy.exists(a) && busy[a] > 0) busy[a] = busy[a] - 1;
          if (busy_port.exists({2'(t.port), a}) && busy_port[{2'(t.port), a}] > 0)
            busy_port[{2'(t.port), a}] = busy_port[{2'(t.port), a}] - 1;
          bump_epoch(t.port, a);
          changed_at[a] = now;
          changed_by[a] = t.port;
          if (resp == 2'b10 && line_rsp == RSP_SLVERR) begin
            // A line request answered SLVERR was not applied
          end else if ((resp != 2'b00 && !(must_any && line_rsp == RSP_OKAY)) ||
                       contended.exists(a)) begin
            unknown[a] = 1'b1;
          end else if (!last_seq.exists(
                  {2'(t.port), a}
              ) || int'(t.seq) > last_seq[{2'(t.port), a}]) begin
            // Writes of one port take effect in acceptance order, whatever order their B come in
            mem[a] = t.wdata[i][8*a[3:0]+:8];
            last_seq[{2'(t.port), a}] = int'(t.seq);
            if (unknown.exists(a)) unknown.delete(a);
          end
          if (busy[a] == 0 && contended.exists(a)) contended.delete(a);
        end
      end
    end
    // A full line written with no error of the line while the write was in flight
    if (resp == 2'b00)
      foreach (t.lines[k])
      if (line_full(t, k) && k < t.err_events_at_accept.size() &&
          (err_events.exists(t.lines[k]) ? err_events[t.lines[k]] : 0) ==
          t.err_events_at_accept[k])
        line_whole(t.lines[k]);
    foreach (inflight[t.port][k])
    if (inflight[t.port][k] == t) begin
      inflight[t.port].delete(k);
      break;
    end
  endfunction

  // READS
  // Line request k of write w covers byte a with a strobe
  function bit writes_byte(gyb_axi_txn w, bit [ADDR_W-1:0] a, output int unsigned k);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < w.beats(); i++) begin
      w.beat_bytes(i, lo, hi);
      if (a >= lo && a <= hi && w.wstrb[i][a[3:0]]) begin
        k = w.beat_line[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit strict_for(gyb_axi_txn t);
    return pass_strict_all || (pass_strict_pred && predict[t.part]);
  endfunction

  // Captures at AR, per byte, the value after each possible place of the read among its own
  // port's write line requests in flight to the same line: those whose data was complete come
  // before it, and it may take effect before each one whose data was not. Bytes that another
  // port's write may change while the read is in flight are not checked.
  function void read_begin(gyb_axi_txn t, int unsigned now);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit stable;
    bit [7:0] v;
    bit [7:0] cand[$];
    int unsigned k;
    int unsigned kw;
    int last;
    gyb_axi_txn w;
    bit passing;
    bit behind;
    if (t.expect_err) return;
    lines_accessed += t.lines.size();
    capture_err(t);
    passing = 1'b0;
    behind = 1'b0;
    // Only own writes that share a line with the read matter
    t.rd_deps.delete();
    foreach (inflight[t.port][d]) begin
      w = inflight[t.port][d];
      foreach (w.lines[m]) if (t.exists_line(w.lines[m])) begin
        t.rd_deps.push_back(w);
        break;
      end
    end
    t.rd_viable.delete();
    t.rd_pass_w.delete();
    t.rd_pass_k.delete();
    // Own write line requests to each line that the read may pass, in order
    foreach (t.lines[j]) begin
      t.rd_viable.push_back('1);
      foreach (t.rd_deps[d]) begin
        w = t.rd_deps[d];
        foreach (w.lines[m])
        if (w.lines[m] == t.lines[j] && !(w.line_data_at[m] >= 0 && w.line_data_at[m] < int'(now)))
        begin
          t.rd_pass_w.push_back(w);
          t.rd_pass_k.push_back(m);
          t.rd_pass_line.push_back(j);
        end
      end
    end
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < t.beats(); i++) begin
      t.beat_bytes(i, lo, hi);
      k = t.beat_line[i];
      /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++) begin
        stable = !unknown.exists(a) && !contended.exists(a) &&
            !(changed_at.exists(a) && changed_at[a] == now && changed_by[a] != t.port);
        if (stable && busy.exists(a)) begin
          if (busy[a] > (busy_port.exists({2'(t.port), a}) ? busy_port[{2'(t.port), a}] : 0))
            stable = 1'b0;
        end
        t.rd_stable[a] = stable;
        t.rd_epoch[a] = other_epoch(t.port, a);
        if (!stable) continue;
        v = expect_byte(a);
        last = last_seq.exists({2'(t.port), a}) ? last_seq[{2'(t.port), a}] : -1;
        foreach (t.rd_deps[d]) begin
          w = t.rd_deps[d];
          if (int'(w.seq) <= last || !writes_byte(w, a, kw)) continue;
          if (w.line_data_at[kw] >= 0 && w.line_data_at[kw] < int'(now)) begin
            v = w.wdata[byte_beat(w, a)][8*a[3:0]+:8];
            behind = 1'b1;
          end
        end
        cand.delete();
        cand.push_back(v);
        foreach (t.rd_pass_w[j]) begin
          if (t.rd_pass_line[j] != k) continue;
          w = t.rd_pass_w[j];
          if (writes_byte(w, a, kw) && kw == t.rd_pass_k[j]) begin
            v = w.wdata[byte_beat(w, a)][8*a[3:0]+:8];
            passing = 1'b1;
          end
          cand.push_back(v);
        end
        t.rd_cand[a] = cand;
      end
    end
    if (passing) reads_passing++;
    if (behind) reads_behind++;
  endfunction

  // Beat of write w that carries byte a
  function int unsigned byte_beat(gyb_axi_txn w, bit [ADDR_W-1:0] a);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < w.beats(); i++) begin
      w.beat_bytes(i, lo, hi);
      if (a >= lo && a <= hi && w.wstrb[i][a[3:0]]) return i;
    end
    return 0;
  endfunction

  // Returns an empty string when the beat is as predicted
  function string check_read_beat(gyb_axi_txn t, int unsigned i, bit [S_DATA_W-1:0] data,
                                  bit [1:0] resp);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit [7:0] got;
    bit [1:0] line_rsp;
    bit [31:0] match;
    bit dep_failed;
    bit strict;
    int unsigned k;
    t.beat_bytes(i, lo, hi);
    if (t.expect_err) begin
      if (resp != 2'b10) return $sformatf("beat %0d resp %0d, expected SLVERR", i, resp);
      return "";
    end
    line_rsp = t.pred_valid ? t.pred_err[t.beat_line[i]] : RSP_OKAY;
    if (resp != 2'b00) begin
      if (resp == 2'b10 && (line_err_ok(t, t.beat_line[i]) || line_rsp != RSP_OKAY))
        return "";
      return $sformatf("beat %0d resp %0d, expected OKAY", i, resp);
    end
    if (line_rsp == RSP_SLVERR)
      return $sformatf("beat %0d answered OKAY, expected SLVERR (poisoned or lost line)", i);
    // An own write that was not applied leaves the captured values wrong
    dep_failed = 1'b0;
    foreach (t.rd_deps[d])
    if (t.rd_deps[d].done && t.rd_deps[d].resp.size() > 0 && t.rd_deps[d].resp[0] != 2'b00)
      dep_failed = 1'b1;
    k = t.beat_line[i];
    // The order against a W beat taken in the AR cycle is free
    strict = strict_for(t);
    foreach (t.rd_pass_w[j])
    if (t.rd_pass_w[j].line_data_at[t.rd_pass_k[j]] == int'(t.t_accept)) strict = 1'b0;
    /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++) begin
      if (dep_failed || !t.rd_stable[a] || !t.rd_cand.exists(a) ||
          other_epoch(t.port, a) != t.rd_epoch[a] || unknown.exists(a)) begin
        bytes_skipped++;
        continue;
      end
      got = data[8*a[3:0]+:8];
      match = '0;
      foreach (t.rd_cand[a][j]) if (t.rd_cand[a][j] == got) match[j] = 1'b1;
      if (strict) match &= 32'd1;
      bytes_checked++;
      if ((t.rd_viable[k] & match) == '0) begin
        if (t.rd_cand[a].size() == 1 || strict)
          return $sformatf(
              "beat %0d byte %010h read %02h expected %02h", i, a, got, t.rd_cand[a][0]
          );
        return $sformatf(
            "beat %0d byte %010h read %02h, no place among %0d own write lines in flight gives it%s",
            i,
            a,
            got,
            t.rd_cand[a].size() - 1,
            (match != '0) ? " together with the line's other bytes" : ""
        );
      end
      t.rd_viable[k] &= match;
    end
    return "";
  endfunction

  function int unsigned epoch_now(bit [ADDR_W-1:0] a);
    return epoch.exists(a) ? epoch[a] : 0;
  endfunction

  // PARTITIONS
  function void set_private(int unsigned p, bit [SET_W-1:0] base, int unsigned size,
                            bit [NUM_WAYS-1:0] mask);
    predict[p] = 1'b1;
    region_base[p] = base;
    region_size[p] = size;
    way_mask[p] = mask;
  endfunction

  function void clear_private();
    foreach (predict[p]) predict[p] = 1'b0;
    pool_part = -1;
  endfunction

  // Domain of p in a bank under the given retired ways: p while it keeps a way there, else the
  // pool; -1 when that has no way either, so every miss is bypass
  function int domain_in(int unsigned p, int unsigned bank, bit [NUM_WAYS-1:0] gone);
    if ((way_mask[p] & ~gone) != '0) return int'(p);
    if (pool_part >= 0 && (way_mask[pool_part] & ~gone) != '0) return pool_part;
    return -1;
  endfunction

  // Retirement and restore sweeps: every line that the new retired ways and domains do not keep
  // is cleaned and invalidated, so its data stays as the shadow memory holds it. Only valid when
  // no predicted request is in flight during the sweep.
  function void set_retired(int unsigned bank, bit [NUM_WAYS-1:0] gone);
    int d;
    int unsigned o;
    /*verilator unroll_disable*/ for (int unsigned s = 0; s < NUM_SETS; s++)
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (!way_valid[bank][s][w]) continue;
      o = way_owner[bank][s][w];
      d = domain_in(o, bank, gone);
      if (d >= 0 && !gone[w] && way_mask[d][w] && translate(d, way_line[bank][s][w]) == s)
        continue;
      if (way_dirty[bank][s][w]) begin
        if (way_poison[bank][s][w]) line_poison[way_line[bank][s][w]] = 1'b1;
        else if (line_poison.exists(way_line[bank][s][w]))
          line_poison.delete(way_line[bank][s][w]);
      end
      way_valid[bank][s][w] = 1'b0;
    end
    retired[bank] = gone;
  endfunction

  function int unsigned translate(int unsigned p, bit [LINE_ADDR_W-1:0] line);
    bit [SET_W-1:0] m;
    bit [SET_W-1:0] index;
    m = SET_W'((1 << region_size[p]) - 1);
    index = line[BANK_W+:SET_W];
    return int'(SET_W'((region_base[p] & ~m) | (index & m)));
  endfunction

  // PSEUDO-LRU
  function void plru_touch(int unsigned bank, int unsigned set, int unsigned way);
    int unsigned node;
    bit dir;
    node = 0;
    /*verilator unroll_disable*/ for (int level = 0; level < 4; level++) begin
      dir = way[3-level];
      plru[bank][set][node] = ~dir;
      node = 2 * node + 1 + dir;
    end
  endfunction

  function int unsigned plru_victim(int unsigned bank, int unsigned set, bit [NUM_WAYS-1:0] mask);
    int unsigned node;
    int unsigned lo;
    int unsigned span;
    bit left_has;
    bit right_has;
    bit dir;
    node = 0;
    lo   = 0;
    span = NUM_WAYS;
    /*verilator unroll_disable*/ for (int level = 0; level < 4; level++) begin
      left_has  = 1'b0;
      right_has = 1'b0;
      /*verilator unroll_disable*/ for (int unsigned w = lo; w < lo + span / 2; w++) left_has |= mask[w];
      /*verilator unroll_disable*/ for (int unsigned w = lo + span / 2; w < lo + span; w++) right_has |= mask[w];
      if (left_has && !right_has) dir = 1'b0;
      else if (right_has && !left_has) dir = 1'b1;
      else dir = plru[bank][set][node];
      if (dir) lo = lo + span / 2;
      span = span / 2;
      node = 2 * node + 1 + dir;
    end
    return lo;
  endfunction

  // One conclusive lookup of a predicted partition; pending counts as present
  function bit lookup(int unsigned p, bit [LINE_ADDR_W-1:0] line, bit wr = 1'b0, bit full = 1'b0);
    int unsigned bank;
    int unsigned set;
    int victim;
    int d;
    bit [NUM_WAYS-1:0] alloc;
    bank = int'(line[BANK_W-1:0]);
    d = domain_in(p, bank, retired[bank]);
    set = translate((d < 0) ? p : d, line);
    alloc = (d < 0) ? '0 : way_mask[d] & ~retired[bank];
    last_rsp = RSP_OKAY;
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (way_valid[bank][set][w] && !retired[bank][w] && way_line[bank][set][w] == line) begin
        // A write covering all 64 bytes clears poison, a partial write keeps it
        if (wr) begin
          way_dirty[bank][set][w] = 1'b1;
          if (full) way_poison[bank][set][w] = 1'b0;
        end else if (way_poison[bank][set][w]) begin
          last_rsp = RSP_SLVERR;
        end
        plru_touch(bank, set, w);
        predicted_hits++;
        return 1'b1;
      end
    end
    // A miss matching a lost-line record is answered SLVERR and allocates nothing
    if (lost_match(bank, line)) begin
      last_rsp = RSP_SLVERR;
      predicted_misses++;
      return 1'b0;
    end
    // Bypass: served from DRAM or written there, nothing installed
    if (alloc == '0) begin
      predicted_misses++;
      if (!wr && line_poison.exists(line)) last_rsp = RSP_SLVERR;
      return 1'b0;
    end
    victim = -1;
    /*verilator unroll_disable*/ for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (alloc[w] && !way_valid[bank][set][w]) victim = w;
    end
    if (victim < 0) victim = plru_victim(bank, set, alloc);
    if (way_valid[bank][set][victim] && way_dirty[bank][set][victim]) begin
      if (way_poison[bank][set][victim]) line_poison[way_line[bank][set][victim]] = 1'b1;
      else if (line_poison.exists(way_line[bank][set][victim]))
        line_poison.delete(way_line[bank][set][victim]);
    end
    way_valid[bank][set][victim] = 1'b1;
    way_line[bank][set][victim] = line;
    way_owner[bank][set][victim] = p;
    way_dirty[bank][set][victim] = wr;
    // A full-line write miss reads nothing from DRAM
    way_poison[bank][set][victim] = line_poison.exists(line) && !(wr && full);
    if (way_poison[bank][set][victim] && !wr) last_rsp = RSP_SLVERR;
    plru_touch(bank, set, victim);
    predicted_misses++;
    return 1'b0;
  endfunction

  // All 64 bytes of line request k carry a strobe
  function bit line_full(gyb_axi_txn t, int unsigned k);
    bit [ADDR_W-1:0] lo;
    bit [ADDR_W-1:0] hi;
    bit [LINE_BYTES-1:0] covered;
    covered = '0;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < t.beats(); i++) begin
      if (t.beat_line[i] != k) continue;
      t.beat_bytes(i, lo, hi);
      /*verilator unroll_disable*/ for (bit [ADDR_W-1:0] a = lo; a <= hi; a++)
      if (t.wstrb[i][a[3:0]]) covered[a[OFFSET_W-1:0]] = 1'b1;
    end
    return &covered;
  endfunction

  // Reads are looked up at acceptance. A write line request is looked up once its data is
  // complete, because every read accepted before that passes it.
  function void predict_txn(gyb_axi_txn t);
    t.pred_valid = 1'b0;
    t.pred_hit.delete();
    t.pred_err.delete();
    t.pred_done.delete();
    if (t.expect_err || !predict[t.part]) return;
    t.pred_valid = 1'b1;
    foreach (t.lines[k]) begin
      t.pred_hit.push_back(1'b0);
      t.pred_err.push_back(RSP_OKAY);
      t.pred_done.push_back(1'b0);
    end
    if (!t.is_write) begin
      foreach (t.lines[k]) predict_line(t, k);
    end else begin
      foreach (t.lines[k]) if (t.line_data_at[k] >= 0) write_line_ready(t, k);
    end
  endfunction

  function void predict_line(gyb_axi_txn t, int unsigned k);
    t.pred_hit[k] = lookup(int'(t.part), t.lines[k], t.is_write,
                           t.is_write && line_full(t, k));
    t.pred_err[k] = last_rsp;
    t.pred_done[k] = 1'b1;
  endfunction

  // The last W beat of line request k was taken; earlier lines of the write go first
  function void write_line_ready(gyb_axi_txn t, int unsigned k);
    if (!t.pred_valid || !t.accepted) return;
    /*verilator unroll_disable*/ for (int unsigned j = 0; j <= k; j++)
    if (!t.pred_done[j]) predict_line(t, j);
  endfunction

  // ERRORS
  function bit lost_match(int unsigned bank, bit [LINE_ADDR_W-1:0] line);
    bit [SET_W-1:0] index;
    index = line[BANK_W+:SET_W];
    if (lost_overflow[bank]) return 1'b1;
    foreach (lost_idx[bank][r]) if ((index & lost_mask[bank][r]) == lost_idx[bank][r]) return 1'b1;
    return 1'b0;
  endfunction

  function void lost_clear(int unsigned bank);
    lost_idx[bank].delete();
    lost_mask[bank].delete();
    lost_overflow[bank] = 1'b0;
  endfunction

  // Index mask of the smallest predicted domain holding (set, way); the pool when none
  function bit [SET_W-1:0] lost_mask_of(int unsigned set, int unsigned way);
    int unsigned best;
    bit [SET_W-1:0] m;
    bit [SET_W-1:0] result;
    best = SET_W + 1;
    result = '1;
    foreach (predict[p]) begin
      if (!predict[p] || !way_mask[p][way]) continue;
      m = SET_W'((1 << region_size[p]) - 1);
      if (((SET_W'(set) ^ region_base[p]) & ~m) != '0) continue;
      if (region_size[p] < best) begin
        best   = region_size[p];
        result = m;
      end
    end
    return result;
  endfunction

  // Two bits flipped in a data word of (bank, set, way), found by a read or a scrub: a clean
  // line is invalidated, a dirty one poisoned
  function void flip_data_double(int unsigned bank, int unsigned set, int unsigned way);
    if (!way_valid[bank][set][way]) return;
    if (way_dirty[bank][set][way]) way_poison[bank][set][way] = 1'b1;
    else way_valid[bank][set][way] = 1'b0;
  endfunction

  // Two bits flipped in a tag entry: the way becomes invalid; a dirty line is lost and leaves a
  // record. Returns 1 when a record was made.
  function bit flip_tag_double(int unsigned bank, int unsigned set, int unsigned way);
    bit [SET_W-1:0] m;
    bit [LINE_ADDR_W-1:0] line;
    if (!way_valid[bank][set][way]) return 1'b0;
    way_valid[bank][set][way] = 1'b0;
    if (!way_dirty[bank][set][way]) return 1'b0;
    line = way_line[bank][set][way];
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) unknown[{line, 6'(i)}] = 1'b1;
    m = lost_mask_of(set, way);
    if (lost_idx[bank].size() == LOST_RECS) begin
      lost_overflow[bank] = 1'b1;
    end else begin
      lost_idx[bank].push_back(SET_W'(set) & m);
      lost_mask[bank].push_back(m);
    end
    return 1'b1;
  endfunction

  // Expected contents of a line become what DRAM holds now
  function void line_from_dram(bit [LINE_ADDR_W-1:0] line);
    bit [DRAM_WORD_W-1:0] w;
    bit [ADDR_W-1:0] a;
    /*verilator unroll_disable*/ for (int unsigned i = 0; i < LINE_BYTES; i++) begin
      a = {line, 6'(i)};
      w = a[ADDR_W-1:5];
      mem[a] = dram_mem.exists(w) ? dram_mem[w][8*a[4:0]+:8] : dram_init_byte(a);
      if (unknown.exists(a)) unknown.delete(a);
    end
  endfunction

  // A fill answered with an error installs nothing: the way its miss took is free again
  function void fill_failed(int unsigned p, bit [LINE_ADDR_W-1:0] line);
    int w;
    int unsigned set;
    set = translate(p, line);
    w = find_way(line, set);
    if (w >= 0) way_valid[line[BANK_W-1:0]][set][w] = 1'b0;
  endfunction

  // Way of a line in the predicted cache state, -1 when absent
  function int find_way(bit [LINE_ADDR_W-1:0] line, int unsigned set);
    int unsigned bank;
    bank = int'(line[BANK_W-1:0]);
    /*verilator unroll_disable*/ for (int unsigned w = 0; w < NUM_WAYS; w++)
    if (way_valid[bank][set][w] && way_line[bank][set][w] == line) return int'(w);
    return -1;
  endfunction
endclass
