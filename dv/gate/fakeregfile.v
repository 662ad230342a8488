// The PDK's models of these macros have other pins, so these follow gct_ram_1r1w. The
// read word is held while ren_in is low, and a read of the address written on the same
// edge returns the old word.
module gate_regfile #(
    parameter integer Words = 64,
    parameter integer Bits  = 64,
    parameter integer AddrW = 6
) (
    input                  rclk,
    input                  wclk,
    input                  ren_in,
    input                  wen_in,
    input      [AddrW-1:0] raddr_in,
    input      [AddrW-1:0] waddr_in,
    input      [ Bits-1:0] wdata_in,
    input      [ Bits-1:0] wmask_in,
    output reg [ Bits-1:0] rdata_out
);

  reg [Bits-1:0] words[0:Words-1];

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= words[raddr_in];
  end

  always @(posedge wclk) begin
    if (wen_in) words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input         wen_in,
    input  [ 5:0] raddr_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    output [63:0] rdata_out
);

  gate_regfile #(
      .Words(64),
      .Bits (64),
      .AddrW(6)
  ) u_core (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input         wen_in,
    input  [ 4:0] raddr_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in,
    output [45:0] rdata_out
);

  gate_regfile #(
      .Words(32),
      .Bits (46),
      .AddrW(5)
  ) u_core (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .wen_in   (wen_in),
      .raddr_in (raddr_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rdata_out(rdata_out)
  );

endmodule

// Single-port SRAM with the PDK macro's pins. The read word is held while ce_in is low or
// a write takes the port.
module fakeram7_2048x39 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [10:0] addr_in,
    input      [38:0] wd_in,
    output reg [38:0] rd_out
);

  reg [38:0] words[0:2047];

  always @(posedge clk) begin
    if (ce_in && we_in) words[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= words[addr_in];
  end

endmodule
