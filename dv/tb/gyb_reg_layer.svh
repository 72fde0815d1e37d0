// Register access by name; offsets follow the register map.
class gyb_reg_layer;
  gyb_apb_host host;
  int unsigned offset[string];  // empty until the register map is known

  function new(gyb_apb_host apb_host);
    host = apb_host;
  endfunction

  function bit known(string name);
    if (offset.exists(name)) return 1'b1;
    tb_error($sformatf("register %s is not in the register map", name));
    return 1'b0;
  endfunction

  task write(string name, bit [APB_DATA_W-1:0] data, output bit slverr);
    slverr = 1'b1;
    if (!known(name)) return;
    host.write(APB_ADDR_W'(offset[name]), data, slverr);
  endtask

  task read(string name, output bit [APB_DATA_W-1:0] data, output bit slverr);
    data = '0;
    slverr = 1'b1;
    if (!known(name)) return;
    host.read(APB_ADDR_W'(offset[name]), data, slverr);
  endtask

  // PARTITION TABLE
  task set_partition(int unsigned p, bit pooled, bit [SET_W-1:0] base, int unsigned size,
                     bit [NUM_WAYS-1:0] way_mask, int unsigned mshr_rsv, int unsigned wb_rsv,
                     output bit ok);
    bit slverr;
    ok = 1'b0;
    write($sformatf("PART%0d_REGION", p), {15'd0, pooled, 4'(size), 4'd0, base}, slverr);
    if (slverr) return;
    write($sformatf("PART%0d_WAYS", p), {16'd0, way_mask}, slverr);
    if (slverr) return;
    write($sformatf("PART%0d_RSV", p), {8'd0, 8'(wb_rsv), 8'd0, 8'(mshr_rsv)}, slverr);
    if (slverr) return;
    ok = 1'b1;
  endtask

  task commit(output bit ok);
    bit slverr;
    write("COMMIT", 32'd1, slverr);
    ok = !slverr;
  endtask

  task set_timeouts(int unsigned rd_cycles, int unsigned wr_cycles, output bit ok);
    bit slverr;
    ok = 1'b0;
    write("RD_TIMEOUT", rd_cycles, slverr);
    if (slverr) return;
    write("WR_TIMEOUT", wr_cycles, slverr);
    ok = !slverr;
  endtask

  task release_holds(output bit ok);
    bit slverr;
    write("RELEASE", 32'd3, slverr);
    ok = !slverr;
  endtask
endclass
