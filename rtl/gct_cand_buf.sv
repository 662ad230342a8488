`include "gct_assert.svh"

module gct_cand_buf
  import gct_pkg::*;
#(
    parameter int unsigned NumTypes = 2,
    parameter int unsigned Region = 0,
    localparam int unsigned PassW = $clog2(SeedsPerEngine / SeedsPerPass)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the assertion macros sample the reset through disable iff
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic clear_i,
    input logic clear_page_i,

    // pass writes, already filtered for this region
    input logic                     wr_valid_i[GrantsPerCycle],
    input logic                     wr_page_i [GrantsPerCycle],
    input logic  [       TypeW-1:0] wr_stype_i[GrantsPerCycle],
    input logic  [       PassW-1:0] wr_pass_i [GrantsPerCycle],
    input logic  [SeedsPerPass-1:0] wr_seeds_i[GrantsPerCycle],
    input cand_t [SeedsPerPass-1:0] wr_cand_i [GrantsPerCycle],

    input  cand_rd_t rd_i,
    output cand_t    rd_data_o
);

  localparam int unsigned PassBitW = $clog2(SeedsPerPass);
  localparam int unsigned Positions = NumTypes * SeedsPerEngine;
  localparam int unsigned PosIdxW = $clog2(Positions);
  localparam int unsigned PassesPerType = SeedsPerEngine / SeedsPerPass;
  localparam int unsigned Rows = CandPages * NumTypes * PassesPerType;
  localparam int unsigned RowAddrW = $clog2(Rows);

  typedef struct packed {
    helix_t                par;
    logic [NumLayers-1:0]  hit;
    stub_t [NumLayers-1:0] stub;
  } cand_data_t;

  typedef cand_data_t [SeedsPerPass-1:0] cand_row_t;

  function automatic logic [RowAddrW-1:0] row_of(logic page, logic [TypeW-1:0] stype,
                                                 logic [PassW-1:0] pass);
    return RowAddrW'((32'(page) * NumTypes + 32'(stype)) * PassesPerType + 32'(pass));
  endfunction

  // write rows and their addresses
  cand_row_t                wr_row [GrantsPerCycle];
  logic      [RowAddrW-1:0] wr_addr[GrantsPerCycle];

  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_port
    for (genvar k = 0; k < SeedsPerPass; k++) begin : g_seed
      assign wr_row[p][k].par  = wr_cand_i[p][k].par;
      assign wr_row[p][k].hit  = wr_cand_i[p][k].hit;
      assign wr_row[p][k].stub = wr_cand_i[p][k].stub;
    end

    assign wr_addr[p] = row_of(wr_page_i[p], wr_stype_i[p], wr_pass_i[p]);
  end

  // Rows are kept in flops, one copy written by both ports. Two passes of the region can finish
  // in one cycle, and a register file takes one write per cycle, so a macro array would need a
  // copy per port at a quarter of its depth.
  cand_row_t rows_q[Rows];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Rows; j++) begin
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (wr_valid_i[p] && 32'(wr_addr[p]) == j) begin
          rows_q[j] <= wr_row[p];
        end
      end
    end
  end

  // valid bits, cleared for the page at the window start
  logic [CandPages-1:0][Positions-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (clear_i) begin
        valid_q[clear_page_i] <= '0;
      end
      for (int p = 0; p < GrantsPerCycle; p++) begin
        if (wr_valid_i[p]) begin
          for (int k = 0; k < SeedsPerPass; k++) begin
            if (wr_seeds_i[p][k]) begin
              valid_q[wr_page_i[p]][PosIdxW'({
                wr_stype_i[p], wr_pass_i[p], PassBitW'(k)
              })] <= wr_cand_i[p][k].valid;
            end
          end
        end
      end
    end
  end

  // read, two cycles
  logic                rd_in_range;
  logic [ PosIdxW-1:0] rd_pos_index;
  logic [   TypeW-1:0] rd_stype;
  logic [   PassW-1:0] rd_pass;
  logic [PassBitW-1:0] rd_seed;
  logic [RowAddrW-1:0] rd_row_addr;

  assign rd_in_range  = 32'(rd_i.pos) < Positions;
  assign rd_pos_index = rd_in_range ? rd_i.pos[PosIdxW-1:0] : '0;
  assign rd_stype     = rd_i.pos[PassBitW+PassW+:TypeW];
  assign rd_pass      = rd_i.pos[PassBitW+:PassW];
  assign rd_seed      = rd_i.pos[PassBitW-1:0];
  assign rd_row_addr  = row_of(rd_i.page, rd_stype, rd_pass);

  logic                  rd_valid_q;
  logic       [PosW-1:0] rd_pos_q;
  cand_data_t            rd_cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_pos_q   <= '0;
    end else begin
      rd_valid_q <= rd_i.valid && rd_in_range && valid_q[rd_i.page][rd_pos_index];
      rd_pos_q   <= rd_i.pos;
    end
  end

  // a read of a row being written returns the old row, as a RAM would
  always_ff @(posedge clk_i) begin
    if (rd_i.valid && rd_in_range) begin
      rd_cand_q <= rows_q[rd_row_addr][rd_seed];
    end
  end

  cand_t rd_word;
  cand_t rd_data_q;

  // the word is built here and registered whole, because Verilator 5.052 with line coverage drops
  // the type field when the register takes its fields one by one (test case verilator_wide_field)
  always_comb begin
    rd_word            = '0;
    rd_word.valid      = 1'b1;
    rd_word.cid.region = RegionW'(Region);
    rd_word.cid.stype  = rd_pos_q[PassBitW+PassW+:TypeW];
    rd_word.cid.index  = rd_pos_q[SeedIdxW-1:0];
    rd_word.par        = rd_cand_q.par;
    rd_word.hit        = rd_cand_q.hit;
    rd_word.stub       = rd_cand_q.stub;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else if (rd_valid_q) begin
      rd_data_q <= rd_word;
    end else begin
      rd_data_q <= '0;
    end
  end

  assign rd_data_o = rd_data_q;

  // a page is written by one event and read by admission of an earlier one
  for (genvar p = 0; p < GrantsPerCycle; p++) begin : g_check
    `GCT_ASSERT(no_write_to_read_page, wr_valid_i[p] && rd_i.valid |-> wr_page_i[p] != rd_i.page)
    `GCT_ASSERT(no_write_to_cleared_page, wr_valid_i[p] && clear_i |-> wr_page_i[p] != clear_page_i)
    `GCT_ASSERT(write_known_type, wr_valid_i[p] |-> 32'(wr_stype_i[p]) < NumTypes)
    `GCT_ASSERT(write_row_in_range, wr_valid_i[p] |-> 32'(wr_addr[p]) < Rows)
  end

  `GCT_ASSERT(no_clear_of_read_page, clear_i && rd_i.valid |-> clear_page_i != rd_i.page)
  `GCT_ASSERT(
      writes_on_two_rows,
      wr_valid_i[0] && wr_valid_i[GrantsPerCycle-1] |-> wr_addr[0] != wr_addr[GrantsPerCycle-1])
  `GCT_ASSERT(read_row_in_range, rd_i.valid && rd_in_range |-> 32'(rd_row_addr) < Rows)
  `GCT_COVER(two_writes, wr_valid_i[0] && wr_valid_i[GrantsPerCycle-1])
  `GCT_ASSERT_INIT(types_fit_position, NumTypes * SeedsPerEngine <= 2 ** PosW)

endmodule
