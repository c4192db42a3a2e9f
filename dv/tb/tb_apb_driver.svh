class tb_apb_driver;
  virtual tb_apb_if vif;
  int unsigned timeout = 100000;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    idle_outputs();
  endfunction

  function void idle_outputs();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // setup phase, then access phase until pready; inputs change just after the clock edge
  task transfer(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                bit [APB_DATA_W/8-1:0] strb, output bit [APB_DATA_W-1:0] rdata, output bit slverr);
    int unsigned waited;
    @(posedge vif.clk_i);
    #1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : '0;
    vif.pstrb = write ? strb : '0;
    vif.pprot = '0;
    @(posedge vif.clk_i);
    #1;
    vif.penable = 1'b1;
    waited = 0;
    forever begin
      bit ready;
      @(posedge vif.clk_i);
      ready  = vif.pready;
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      #1;
      if (ready) break;
      waited++;
      if (waited > timeout) tb_fail($sformatf("APB transfer to %h never completes", addr));
    end
    idle_outputs();
  endtask

  task write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data, bit expect_error = 0);
    bit [APB_DATA_W-1:0] unused;
    bit slverr;
    transfer(1'b1, addr, data, '1, unused, slverr);
    if (slverr != expect_error) begin
      tb_fail($sformatf("APB write %h to %h answers pslverr %b", data, addr, slverr));
    end
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data,
            input bit expect_error = 0);
    bit slverr;
    transfer(1'b0, addr, '0, '0, data, slverr);
    if (slverr != expect_error) begin
      tb_fail($sformatf("APB read of %h answers pslverr %b", addr, slverr));
    end
  endtask
endclass
