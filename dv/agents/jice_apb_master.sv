// jice_apb_master: APB4 master of the top-level bench (pclk domain).
// Function: one transfer at a time (a semaphore orders the callers): setup phase (PSEL,
//           address, direction, write data, strobes), access phase (PENABLE) until PREADY,
//           then PRDATA and PSLVERR are returned. Read transfers drive PSTRB 0 as APB4
//           requires. A transfer whose PREADY does not come within timeout pclk cycles is
//           reported and ended. Counts the transfers and the core cycle of the last one.
class jice_apb_master;

  virtual jice_tb_apb_if apb;
  virtual jice_tb_ctl_if ctl;
  semaphore              lock;
  int unsigned           timeout;
  longint unsigned       n_xfers;
  longint unsigned       last_cycle;
  int unsigned           idle_max;  // random idle pclk cycles before a transfer, 0..idle_max

  function new(virtual jice_tb_apb_if a, virtual jice_tb_ctl_if c);
    apb         = a;
    ctl         = c;
    lock        = new(1);
    timeout     = 2000;
    n_xfers     = 0;
    last_cycle  = 0;
    idle_max    = 1;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
  endfunction

  task xfer(bit wr, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
            output logic [31:0] rdata, output bit slverr);
    int unsigned n;
    lock.get(1);
    repeat ($urandom_range(idle_max, 0)) @(posedge apb.pclk);
    @(posedge apb.pclk);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= wr;
    apb.paddr   <= addr;
    apb.pwdata  <= wr ? wdata : 32'($urandom);
    apb.pstrb   <= wr ? strb : 4'b0000;
    apb.pprot   <= 3'b000;
    @(posedge apb.pclk);
    apb.penable <= 1'b1;
    n = 0;
    do begin
      @(posedge apb.pclk);
      n++;
    end while (apb.pready !== 1'b1 && n < timeout);
    if (apb.pready !== 1'b1) begin
      jice_tb_log::error(
          $sformatf(
          "APB %s of %h: no PREADY within %0d pclk cycles", wr ? "write" : "read", addr, timeout));
      rdata  = 'x;
      slverr = 1'b1;
    end else begin
      rdata  = apb.prdata;
      slverr = (apb.pslverr === 1'b1);
      if ($isunknown(apb.pslverr)) begin
        jice_tb_log::error($sformatf("APB PSLVERR unknown at %h", addr));
      end
      if (!wr && $isunknown(apb.prdata)) begin
        jice_tb_log::error($sformatf("APB PRDATA unknown at %h: %h", addr, apb.prdata));
      end
    end
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    n_xfers++;
    last_cycle = ctl.cycle;
    lock.put(1);
  endtask

  task write(logic [11:0] addr, logic [31:0] data, output bit slverr,
             input logic [3:0] strb = 4'b1111);
    logic [31:0] rd;
    xfer(1'b1, addr, data, strb, rd, slverr);
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, output bit slverr);
    xfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endclass : jice_apb_master
