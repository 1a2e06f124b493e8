// APB4 requester

class bsl_apb_driver;
  virtual bsl_apb_if vif;
  int                timeout = 1000;

  function new(virtual bsl_apb_if vif);
    this.vif = vif;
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

  // Run one transfer, setup then access until PREADY
  task transfer(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata,
                output logic [APB_DATA_W-1:0] rdata, output bit slverr);
    int waited;
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? '1 : '0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge vif.clk);
      waited++;
      if (waited > timeout) $fatal(1, "apb: no PREADY for 0x%03h after %0d cycles", addr, timeout);
    end while (!vif.pready);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task write(logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data, output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    transfer(1, addr, data, unused, slverr);
  endtask

  task read(logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data, output bit slverr);
    transfer(0, addr, '0, data, slverr);
  endtask
endclass
