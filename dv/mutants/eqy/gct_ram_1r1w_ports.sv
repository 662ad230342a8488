// stands in for the register file wrapper in proofs of the candidate buffer. a register
// file stores a word only while its write enable is high, so the write port is kept with
// the address and data zeroed while the enable is low, and the read data is left for the
// proof script to cut to a free input.
module gct_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned MacroDepth = 64,
    parameter int unsigned MacroWidth = 64,
    parameter bit ForceMacro = 1'b0,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic             we_q;
  logic [AddrW-1:0] waddr_q;
  logic [Width-1:0] wdata_q;
  logic             re_q;
  logic [AddrW-1:0] raddr_q;

  always_ff @(posedge clk_i) begin
    we_q    <= we_i;
    waddr_q <= we_i ? waddr_i : '0;
    wdata_q <= we_i ? wdata_i : '0;
    re_q    <= re_i;
    raddr_q <= re_i ? raddr_i : '0;
  end

  assign rdata_o = '0;

endmodule
