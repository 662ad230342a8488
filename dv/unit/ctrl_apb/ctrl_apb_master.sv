`include "gct_assert.svh"

module ctrl_apb_master
  import gct_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  localparam int unsigned MaxWaits = 200;

  longint unsigned cycle = 0;
  longint unsigned done_cycle;
  int unsigned waits;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // inputs change at the falling edge, so no process races the rising edge
  bit active = 1'b0;

  always @(negedge clk_i) begin
    if (!active) begin
      psel_o    = 1'b0;
      penable_o = 1'b0;
    end
  end

  // call right after a rising edge, the setup phase is the next cycle
  task automatic transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                          output logic err);
    @(negedge clk_i);
    active    = 1'b1;
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : ApbDataW'($urandom);
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    @(posedge clk_i);
    while (!pready_i) begin
      waits++;
      if (waits > MaxWaits) begin
        $display("FAIL apb access to %04h never completes", addr);
        $fatal(1);
      end
      @(posedge clk_i);
    end
    rdata      = prdata_i;
    err        = pslverr_i;
    done_cycle = cycle;
    active     = 1'b0;
  endtask

  // wait so that the next transfer completes in the given cycle
  task automatic wait_for_done_at(input longint unsigned target);
    while (cycle + 2 < target) @(posedge clk_i);
    if (cycle + 2 != target) begin
      $display("FAIL transfer scheduled for cycle %0d is too late (now %0d)", target, cycle);
      $fatal(1);
    end
  endtask

  `GCT_ASSERT(enable_after_setup, psel_o && !penable_o |=> psel_o && penable_o)
  `GCT_ASSERT(address_held, psel_o && penable_o && !pready_i |=> $stable(paddr_o) && $stable
                            (pwrite_o))

endmodule
