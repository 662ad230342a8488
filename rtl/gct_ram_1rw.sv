`include "gct_assert.svh"

module gct_ram_1rw #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef GCT_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacro = MacroBuild && Width * Depth > 4096;

  // read data follow a read request by one cycle and are held until the next read
  if (UseMacro) begin : g_macro
`ifdef GCT_ASAP7_MACROS
    localparam int unsigned MacroDepth = 2048;
    localparam int unsigned MacroWidth = 39;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned LowW = $clog2(MacroDepth);

    logic [Rows-1:0][MacroWidth-1:0] row_data;
    logic [  RowW-1:0]               read_row_q;
    logic [MacroWidth-1:0]           wdata_wide;
    logic [  LowW-1:0]               low_addr;

    assign wdata_wide = {{(MacroWidth - Width) {1'b0}}, wdata_i};
    assign low_addr   = LowW'(32'(addr_i) % MacroDepth);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (32'(addr_i) / MacroDepth == row);

      fakeram7_2048x39 u_macro (
          .clk    (clk_i),
          .ce_in  (row_ce),
          .we_in  (we_i),
          .addr_in(low_addr),
          .wd_in  (wdata_wide),
          .rd_out (row_data[row])
      );
    end

    if (Rows > 1) begin : g_read_row
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (req_i && !we_i) begin
          read_row_q <= RowW'(32'(addr_i) / MacroDepth);
        end
      end
    end else begin : g_one_row
      assign read_row_q = '0;
    end

    assign rdata_o = row_data[read_row_q][Width-1:0];

    `GCT_ASSERT_INIT(fits_macro_width, Width <= MacroWidth)
`endif
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `GCT_ASSERT(access_in_range, req_i |-> 32'(addr_i) < Depth)

endmodule
