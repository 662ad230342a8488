`include "gct_assert.svh"

module tb_apb_master
  import gct_pkg::*;
  import tb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [  ApbAddrW-1:0] paddr_o,
    output logic [  ApbDataW-1:0] pwdata_o,
    output logic [ApbDataW/8-1:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic [  ApbDataW-1:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);

  localparam int unsigned MaxWaits = 64;

  tb_apb_request   requests  [$];
  longint unsigned cycle;
  longint unsigned last_done;

  always @(posedge clk_i) cycle <= cycle + 1;

  // called at a rising edge, the setup phase is the next cycle
  task automatic transfer(tb_apb_request item);
    requests.push_back(item);
    @(item.finished);
  endtask

  // the bus changes at falling edges, so a transfer queued at a completing edge follows without a gap
  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    forever begin
      tb_apb_request item;
      @(negedge clk_i);
      if (requests.size() == 0) begin
        psel_o = 1'b0;
        penable_o = 1'b0;
        continue;
      end
      item = requests.pop_front();
      psel_o = 1'b1;
      penable_o = 1'b0;
      pwrite_o = item.write;
      paddr_o = item.address;
      pwdata_o = item.write ? item.wdata : $urandom;
      pstrb_o = (ApbDataW / 8)'($urandom);
      pprot_o = 3'($urandom);
      @(negedge clk_i);
      penable_o  = 1'b1;
      item.waits = 0;
      @(posedge clk_i);
      while (!pready_i) begin
        item.waits++;
        if (item.waits > MaxWaits)
          fail($sformatf("apb access to %04h never completes", item.address));
        @(posedge clk_i);
      end
      item.rdata = prdata_i;
      item.error = pslverr_i;
      item.done_cycle = cycle;
      last_done = cycle;
      ->item.finished;
    end
  end

  `GCT_ASSERT(EnableAfterSetup, psel_o && !penable_o |=> psel_o && penable_o)
  `GCT_ASSERT(AddressHeld, psel_o && penable_o && !pready_i |=> $stable(paddr_o) && $stable
                           (pwrite_o))

endmodule
