// ============================================================================
// sal_tb_apb.svh : APB master for the register file
// ============================================================================

class sal_tb_apb;
  int timeout = 64;

  function void drive_idle();
    apb_vif.psel    = 1'b0;
    apb_vif.penable = 1'b0;
    apb_vif.pwrite  = 1'b0;
    apb_vif.paddr   = '0;
    apb_vif.pwdata  = '0;
  endfunction

  task automatic transfer(bit write, logic [APB_ADDR_WIDTH-1:0] addr,
                          logic [APB_DATA_WIDTH-1:0] wdata, output logic [APB_DATA_WIDTH-1:0] rdata,
                          output bit error);
    int waited = 0;

    // Setup phase, then access phase until PREADY
    @(negedge apb_vif.i_clk);
    apb_vif.psel    = 1'b1;
    apb_vif.penable = 1'b0;
    apb_vif.pwrite  = write;
    apb_vif.paddr   = addr;
    apb_vif.pwdata  = wdata;
    @(negedge apb_vif.i_clk);
    apb_vif.penable = 1'b1;
    do begin
      @(negedge apb_vif.i_clk);
      if (++waited > timeout) tb_fail($sformatf("APB access to 0x%0h never completed", addr));
    end while (!apb_vif.pready_q);
    rdata = apb_vif.prdata_q;
    error = apb_vif.pslverr_q;
    drive_idle();
  endtask

  task automatic write(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] data);
    logic [APB_DATA_WIDTH-1:0] unused;
    bit                        error;
    transfer(1'b1, addr, data, unused, error);
    if (error) tb_fail($sformatf("APB write to 0x%0h returned PSLVERR", addr));
  endtask

  task automatic read(logic [APB_ADDR_WIDTH-1:0] addr, output logic [APB_DATA_WIDTH-1:0] data);
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (error) tb_fail($sformatf("APB read of 0x%0h returned PSLVERR", addr));
  endtask
endclass
