class iocb_apb_driver;
  virtual iocb_apb_if vif;

  function new(virtual iocb_apb_if vif);
    this.vif = vif;
  endfunction

  function void drive_idle();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
  endfunction

  // With at_edge set the caller has just seen a rising edge, and the setup
  // phase starts in the cycle that follows it.
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr, input bit at_edge = 0);
    if (!at_edge) @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do @(posedge vif.clk); while (!vif.pready);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    drive_idle();
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] unused;
    bit        slverr;
    transfer(1'b1, addr, data, unused, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    transfer(1'b0, addr, 32'h0, data, slverr);
  endtask
endclass
