`include "gct_assert.svh"

module gct_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 32,
    parameter int unsigned MacroDepth = 64,
    parameter int unsigned MacroWidth = 64,
    // map to the named shape even below the size threshold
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

`ifdef GCT_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacro = MacroBuild && (ForceMacro || Width * Depth > 4096);

  // read data follows the read enable by one cycle and returns the old word on a
  // same-address write
  if (UseMacro) begin : g_macro
`ifdef GCT_ASAP7_MACROS
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned LowW = $clog2(MacroDepth);

    logic [Rows-1:0][Cols*MacroWidth-1:0] row_data;
    logic [RowW-1:0] read_row_q;
    logic [Cols*MacroWidth-1:0] wdata_wide;

    assign wdata_wide = {{(Cols * MacroWidth - Width) {1'b0}}, wdata_i};

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (32'(waddr_i) / MacroDepth == row);
      assign row_re = re_i && (32'(raddr_i) / MacroDepth == row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [LowW-1:0] raddr;
        logic [LowW-1:0] waddr;
        logic [MacroWidth-1:0] rdata;

        assign raddr = LowW'(32'(raddr_i) % MacroDepth);
        assign waddr = LowW'(32'(waddr_i) % MacroDepth);
        assign row_data[row][col*MacroWidth+:MacroWidth] = rdata;

        if (MacroDepth == 32 && MacroWidth == 46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rdata_out(rdata)
          );
        end else if (MacroDepth == 128 && MacroWidth == 64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rdata_out(rdata)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr),
              .waddr_in (waddr),
              .wdata_in (wdata_wide[col*MacroWidth+:MacroWidth]),
              .wmask_in ('1),
              .rdata_out(rdata)
          );
        end
      end
    end

    if (Rows > 1) begin : g_read_row
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= RowW'(32'(raddr_i) / MacroDepth);
        end
      end
    end else begin : g_one_row
      assign read_row_q = '0;
    end

    assign rdata_o = row_data[read_row_q][Width-1:0];
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `GCT_ASSERT(write_in_range, we_i |-> 32'(waddr_i) < Depth)
  `GCT_ASSERT_INIT(
      known_macro_shape,
      (MacroDepth == 64 && MacroWidth == 64) || (MacroDepth == 32 && MacroWidth == 46) || (MacroDepth == 128 && MacroWidth == 64))
  `GCT_ASSERT(read_in_range, re_i |-> 32'(raddr_i) < Depth)

endmodule
