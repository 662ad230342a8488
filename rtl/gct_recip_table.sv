`include "gct_assert.svh"

module gct_recip_table
  import gct_pkg::*;
#(
    parameter table_e Table = TBL_GAP_RECIP,
    parameter int unsigned Entries = GapEntries,
    // row of the table on the write bus, the seed type of a gap reciprocal table
    parameter int unsigned Row = 0,
    parameter logic [Entries-1:0][RecipW-1:0] Default = '0,
    // register-file shape that holds both banks
    parameter int unsigned MacroDepth = 64,
    parameter int unsigned MacroWidth = 64,
    localparam int unsigned IndexW = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  const_wr_t         const_wr_i,
    input  logic              re_i,
    input  logic              bank_i,
    input  logic [IndexW-1:0] index_i,
    output logic [RecipW-1:0] rdata_o
);

  localparam int unsigned Depth = 2 * Entries;

  // write decode, the fit reciprocal has its entry in the outer index
  logic              we;
  logic [IndexW-1:0] windex;
  logic [  IndexW:0] waddr;
  logic [  IndexW:0] raddr;

  assign we = const_wr_i.en && const_wr_i.table_id == Table
              && (Table == TBL_FIT_RECIP || 32'(const_wr_i.outer) == Row);
  assign windex = (Table == TBL_FIT_RECIP) ? IndexW'(const_wr_i.outer)
                                           : IndexW'(const_wr_i.inner);
  assign waddr = {const_wr_i.bank, windex};
  assign raddr = {bank_i, index_i};

  // both banks in one register file, the bank in the top address bit
  logic [RecipW-1:0] ram_rdata;

  gct_ram_1r1w #(
      .Width     (RecipW),
      .Depth     (Depth),
      .MacroDepth(MacroDepth),
      .MacroWidth(MacroWidth),
      .ForceMacro(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(const_wr_i.data[RecipW-1:0]),
      .re_i   (re_i),
      .raddr_i(raddr),
      .rdata_o(ram_rdata)
  );

  // The register file has no reset, so every entry carries a loaded bit that reset clears, and an
  // entry never written since reset reads as its default.
  logic [Depth-1:0] loaded_q;
  logic             read_loaded_q;
  logic [RecipW-1:0] read_default_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else if (we) begin
      loaded_q[waddr] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_loaded_q <= 1'b0;
    end else if (re_i) begin
      read_loaded_q <= loaded_q[raddr];
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_default_q <= Default[index_i];
    end
  end

  assign rdata_o = read_loaded_q ? ram_rdata : read_default_q;

  `GCT_ASSERT_INIT(recip_table_kind, Table == TBL_GAP_RECIP || Table == TBL_FIT_RECIP)
  `GCT_ASSERT(index_in_range, re_i |-> 32'(index_i) < Entries)

endmodule
