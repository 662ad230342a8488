`include "gct_assert.svh"

module gct_stubmem_cell
  import gct_pkg::*;
#(
    localparam int unsigned PageW = $clog2(MemPages),
    localparam int unsigned CellAddrW = PageW + RowW
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // writes and the page count
    input mem_wr_t              wr_i       [MemBanks],
    input logic    [ PageW-1:0] wr_page_i,
    input logic                 cnt_valid_i,
    input logic    [CountW-1:0] cnt_i,

    // stream reads
    input logic             seed_re_i,
    input logic [PageW-1:0] seed_page_i,
    input logic [ RowW-1:0] seed_row_i,
    input logic             match_re_i,
    input logic [PageW-1:0] match_page_i,
    input logic [ RowW-1:0] match_row_i,

    output stub_t [MemBanks-1:0] seed_entry_o,
    output logic  [  CountW-1:0] seed_count_o,
    output stub_t [MemBanks-1:0] match_entry_o,
    output logic  [  CountW-1:0] match_count_o
);

  // page counts
  logic [CountW-1:0] count_q       [MemPages];
  logic [CountW-1:0] seed_count_q;
  logic [CountW-1:0] match_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < MemPages; p++) begin
        count_q[p] <= '0;
      end
      seed_count_q  <= '0;
      match_count_q <= '0;
    end else begin
      if (cnt_valid_i) begin
        count_q[wr_page_i] <= cnt_i;
      end
      if (seed_re_i) begin
        seed_count_q <= count_q[seed_page_i];
      end
      if (match_re_i) begin
        match_count_q <= count_q[match_page_i];
      end
    end
  end

  assign seed_count_o  = seed_count_q;
  assign match_count_o = match_count_q;

  // banks, one seeding copy and one matching copy written together
  // A bank is below the wrapper's macro threshold but is named onto 32x46 register files
  // all the same. Two of them side by side (164 um2) are smaller than one 64x64 at half
  // depth (229 um2).
  localparam int unsigned BankMacroDepth = 32;
  localparam int unsigned BankMacroWidth = 46;

  for (genvar b = 0; b < MemBanks; b++) begin : gen_bank
    logic [CellAddrW-1:0] waddr;

    assign waddr = {wr_page_i, wr_i[b].row};

    gct_ram_1r1w #(
        .Width     (StubW),
        .Depth     (MemPages * MemRows),
        .MacroDepth(BankMacroDepth),
        .MacroWidth(BankMacroWidth),
        .ForceMacro(1'b1)
    ) u_seed_copy (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_i[b].en),
        .waddr_i(waddr),
        .wdata_i(wr_i[b].data),
        .re_i   (seed_re_i),
        .raddr_i({seed_page_i, seed_row_i}),
        .rdata_o(seed_entry_o[b])
    );

    gct_ram_1r1w #(
        .Width     (StubW),
        .Depth     (MemPages * MemRows),
        .MacroDepth(BankMacroDepth),
        .MacroWidth(BankMacroWidth),
        .ForceMacro(1'b1)
    ) u_match_copy (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (wr_i[b].en),
        .waddr_i(waddr),
        .wdata_i(wr_i[b].data),
        .re_i   (match_re_i),
        .raddr_i({match_page_i, match_row_i}),
        .rdata_o(match_entry_o[b])
    );

    `GCT_ASSERT(no_write_to_seeded_page, seed_re_i && wr_i[b].en |-> wr_page_i != seed_page_i)
    `GCT_ASSERT(no_write_to_matched_page, match_re_i && wr_i[b].en |-> wr_page_i != match_page_i)
  end

  `GCT_ASSERT(count_within_page, cnt_valid_i |-> 32'(cnt_i) <= MemDepth)

endmodule
