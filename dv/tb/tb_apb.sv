// APB master for the register port
package tb_apb_pkg;
  import imc_pkg::*;
  import tb_pkg::*;

  class tb_apb;
    virtual tb_apb_if vif;
    int timeout = 1000;
    int unsigned slverr_seen;

    function new(virtual tb_apb_if apb_vif);
      vif = apb_vif;
    endfunction

    function void idle_outputs();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
    endfunction

    task automatic access (bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                           output bit [APB_DATA_W-1:0] rdata, output bit error);
      int waited = 0;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        if (++waited > timeout) begin
          tb_error($sformatf("APB: no PREADY for %0h within %0d cycles", addr, timeout));
          break;
        end
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      if (error) slverr_seen++;
      @(negedge vif.clk);
      idle_outputs();
    endtask

    // Setup and access phases alone, for accesses around a reset. The access phase is driven
    // when the task returns and stays until end_access.
    task automatic start_access(bit write, bit [APB_ADDR_W-1:0] addr,
                                bit [APB_DATA_W-1:0] wdata);
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = wdata;
      @(negedge vif.clk);
      vif.penable = 1'b1;
    endtask

    // Waits at most limit edges for PREADY, and done stays clear if it never came
    task automatic wait_ready(int limit, output bit done, output bit [APB_DATA_W-1:0] rdata,
                              output bit error);
      done  = 1'b0;
      rdata = '0;
      error = 1'b0;
      repeat (limit) begin
        @(posedge vif.clk);
        if (vif.pready) begin
          done  = 1'b1;
          rdata = vif.prdata;
          error = vif.pslverr;
          if (error) slverr_seen++;
          break;
        end
      end
    endtask

    task automatic end_access();
      @(negedge vif.clk);
      idle_outputs();
    endtask

    task automatic write(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] data);
      bit [APB_DATA_W-1:0] unused;
      bit error;
      access (1'b1, addr, data, unused, error);
      if (error) tb_error($sformatf("APB: write of %0h to %0h answered PSLVERR", data, addr));
    endtask

    task automatic read(bit [APB_ADDR_W-1:0] addr, output bit [APB_DATA_W-1:0] data);
      bit error;
      access (1'b0, addr, '0, data, error);
      if (error) tb_error($sformatf("APB: read of %0h answered PSLVERR", addr));
    endtask
  endclass

endpackage
