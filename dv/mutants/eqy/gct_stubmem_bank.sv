module gct_stubmem_bank
  import gct_pkg::*;
#(
    localparam int unsigned AddrW = $clog2(MemPages * MemRows)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [StubW-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [StubW-1:0] rdata_o
);

  // the bank has no defined state before its first reset, so the proof starts in reset
  logic started_q = 1'b0;
  logic rst_n;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = rst_ni && started_q;

  // one bank copy at the parameters of the stub memory cell
  gct_ram_1r1w #(
      .Width     (StubW),
      .Depth     (MemPages * MemRows),
      .MacroDepth(32),
      .MacroWidth(46),
      .ForceMacro(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

endmodule
