module fakeregfile_64x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 5:0] raddr_in,
    input      [ 5:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  reg [63:0] words[0:63];

  // The PDK's model of this macro has other pins, so this one follows gct_ram_1r1w. The
  // read word is held while ren_in is low, and a read of the address written on the same
  // edge returns the old word.

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= words[raddr_in];
  end

  always @(posedge wclk) begin
    if (wen_in) words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
