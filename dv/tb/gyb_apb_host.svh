// APB4 requester driving one transfer at a time.
class gyb_apb_host;
  virtual gyb_apb_if vif;
  int unsigned       wait_limit = 1000;

  function new(virtual gyb_apb_if apb_vif);
    vif = apb_vif;
  endfunction

  task idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endtask

  // Signals change after a falling edge and are sampled just before the rising edge, so the
  // host never races the block's own clocked processes.
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata, bit [3:0] strb,
                output bit [APB_DATA_W-1:0] rdata, output bit slverr);
    int unsigned waited;
    @(negedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? strb : 4'b0000;
    vif.pprot <= 3'b000;
    @(negedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    forever begin
      #0.5;
      if (vif.pready) break;
      waited++;
      if (waited > wait_limit) begin
        tb_error($sformatf("APB access to %03h got no PREADY", addr));
        break;
      end
      @(negedge vif.clk);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, output bit slverr);
    bit [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, 4'hF, unused, slverr);
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data, output bit slverr);
    transfer(1'b0, addr, '0, 4'h0, data, slverr);
  endtask
endclass
