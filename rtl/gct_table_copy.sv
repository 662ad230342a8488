`include "gct_assert.svh"

module gct_table_copy
  import gct_pkg::*;
#(
    parameter table_e      Table    = TBL_NONE,
    parameter int unsigned Rows     = 1,
    parameter int unsigned Cols     = 1,
    parameter int unsigned Width    = 1,
    // Only the low RowBits of the outer index and ColBits of the inner index are compared, so a
    // copy can keep the address aliasing of the unit that owns it. Zero bits compare as row 0.
    parameter int unsigned RowBits  = ConstOuterW,
    parameter int unsigned ColBits  = ConstInnerW,
    // inner index of the first column held, for a table split by column width
    parameter int unsigned FirstCol = 0,
    // the last column also takes every inner index above its own
    parameter bit          OpenCol  = 1'b0,
    parameter logic [Rows-1:0][Cols-1:0][Width-1:0] Default = '0
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // a copy takes the bits of its own table only
    input  const_wr_t                                 const_wr_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                      bank_i,
    output logic [     1:0][Rows-1:0][Cols-1:0][Width-1:0] banks_o,
    output logic [Rows-1:0][Cols-1:0][Width-1:0]      table_o
);

  localparam int unsigned RowMask = (1 << RowBits) - 1;
  localparam int unsigned ColMask = (1 << ColBits) - 1;

  // write decode
  logic                write;
  logic [Rows-1:0]     row_hit;
  logic [Cols-1:0]     col_hit;
  int unsigned         row_addr;
  int unsigned         col_addr;

  assign write    = const_wr_i.en && const_wr_i.table_id == Table;
  assign row_addr = 32'(const_wr_i.outer) & RowMask;
  assign col_addr = 32'(const_wr_i.inner) & ColMask;

  always_comb begin
    for (int unsigned r = 0; r < Rows; r++) begin
      row_hit[r] = row_addr == r;
    end
    for (int unsigned c = 0; c < Cols; c++) begin
      col_hit[c] = col_addr == FirstCol + c
                   || (OpenCol && c == Cols - 1 && col_addr > FirstCol + c);
    end
  end

  // both banks
  logic [1:0][Rows-1:0][Cols-1:0][Width-1:0] table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= {2{Default}};
    end else if (write) begin
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Cols; c++) begin
          if (row_hit[r] && col_hit[c]) begin
            table_q[const_wr_i.bank][r][c] <= const_wr_i.data[Width-1:0];
          end
        end
      end
    end
  end

  assign banks_o = table_q;
  assign table_o = table_q[bank_i];

  `GCT_ASSERT_INIT(rows_addressable, Rows <= (1 << RowBits))
  `GCT_ASSERT_INIT(cols_addressable, FirstCol + Cols <= (1 << ColBits))
  `GCT_ASSERT_INIT(entry_fits_bus, Width <= ConstDataW)

endmodule
