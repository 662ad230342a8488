`include "gct_assert.svh"

module gct_stubmem
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // reduced sizes for unit tests override the package value
    parameter  int unsigned NumMems = gct_pkg::NumMems,
    // verilator lint_on VARHIDDEN
    localparam int unsigned PageW   = $clog2(MemPages)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // router side
    input mem_wr_t              wr_i       [NumMems][MemBanks],
    input logic    [ PageW-1:0] wr_page_i,
    input logic                 cnt_valid_i,
    input logic    [CountW-1:0] cnt_i      [NumMems],

    // streams
    input  win_t        win_seed_i,
    input  win_t        win_match_i,
    output mem_stream_t seed_stream_o [NumMems],
    output mem_stream_t match_stream_o[NumMems]
);

  localparam int unsigned SeedCycles = MemRows;
  localparam int unsigned StepW = $clog2(MatchStreamCycles);

  // seeding stream position
  logic             seed_active_q;
  logic [PageW-1:0] seed_page_q;
  logic [StepW-1:0] seed_step_q;
  logic             seed_valid_q;
  logic [ RowW-1:0] seed_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_active_q <= 1'b0;
      seed_page_q   <= '0;
      seed_step_q   <= '0;
      seed_valid_q  <= 1'b0;
      seed_row_q    <= '0;
    end else begin
      if (win_seed_i.start) begin
        seed_active_q <= 1'b1;
        seed_page_q   <= win_seed_i.desc.number[PageW-1:0];
        seed_step_q   <= '0;
      end else if (seed_active_q) begin
        seed_active_q <= 32'(seed_step_q) != SeedCycles - 1;
        seed_step_q   <= seed_step_q + StepW'(1);
      end
      seed_valid_q <= seed_active_q;
      seed_row_q   <= seed_step_q[RowW-1:0];
    end
  end

  // matching stream position
  // A match window starts every slot and its stream runs for 80 cycles, so a new start cuts
  // the previous stream short after 72 cycles.
  logic             match_active_q;
  logic [PageW-1:0] match_page_q;
  logic [StepW-1:0] match_step_q;
  logic             match_valid_q;
  logic [ RowW-1:0] match_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_active_q <= 1'b0;
      match_page_q   <= '0;
      match_step_q   <= '0;
      match_valid_q  <= 1'b0;
      match_row_q    <= '0;
    end else begin
      if (win_match_i.start) begin
        match_active_q <= 1'b1;
        match_page_q   <= win_match_i.desc.number[PageW-1:0];
        match_step_q   <= '0;
      end else if (match_active_q) begin
        match_active_q <= 32'(match_step_q) != MatchStreamCycles - 1;
        match_step_q   <= match_step_q + StepW'(1);
      end
      match_valid_q <= match_active_q;
      match_row_q   <= match_step_q[RowW-1:0];
    end
  end

  // memories
  for (genvar m = 0; m < NumMems; m++) begin : gen_mem
    stub_t [MemBanks-1:0] seed_entry;
    stub_t [MemBanks-1:0] match_entry;
    logic  [  CountW-1:0] seed_count;
    logic  [  CountW-1:0] match_count;

    gct_stubmem_cell u_cell (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wr_i         (wr_i[m]),
        .wr_page_i    (wr_page_i),
        .cnt_valid_i  (cnt_valid_i),
        .cnt_i        (cnt_i[m]),
        .seed_re_i    (seed_active_q),
        .seed_page_i  (seed_page_q),
        .seed_row_i   (seed_step_q[RowW-1:0]),
        .match_re_i   (match_active_q),
        .match_page_i (match_page_q),
        .match_row_i  (match_step_q[RowW-1:0]),
        .seed_entry_o (seed_entry),
        .seed_count_o (seed_count),
        .match_entry_o(match_entry),
        .match_count_o(match_count)
    );

    assign seed_stream_o[m] = '{
            valid: seed_valid_q,
            row: seed_row_q,
            count: seed_count,
            entry: seed_entry
        };
    assign match_stream_o[m] = '{
            valid: match_valid_q,
            row: match_row_q,
            count: match_count,
            entry: match_entry
        };
  end

  logic unused_desc;
  assign unused_desc = ^{win_seed_i.desc.valid, win_seed_i.desc.number[EvtW-1:PageW],
                         win_seed_i.desc.tag, win_seed_i.desc.bank, win_seed_i.desc.spy,
                         win_seed_i.desc.link_err, win_match_i.desc.valid,
                         win_match_i.desc.number[EvtW-1:PageW], win_match_i.desc.tag,
                         win_match_i.desc.bank, win_match_i.desc.spy, win_match_i.desc.link_err};

  `GCT_ASSERT(seed_start_after_stream, win_seed_i.start |-> !seed_active_q)
  `GCT_ASSERT(no_write_to_seeded_page, seed_active_q && cnt_valid_i |-> wr_page_i != seed_page_q)
  `GCT_ASSERT(no_write_to_matched_page, match_active_q && cnt_valid_i |-> wr_page_i != match_page_q)

endmodule
