`include "gct_assert.svh"

module gct_format_wr
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumLanes = gct_pkg::NumLanes,
    // verilator lint_on VARHIDDEN
    localparam int unsigned NumRows = 2,
    localparam int unsigned NumTracks = NumLanes * ThreadsPerLane,
    localparam int unsigned RankW = $clog2(NumTracks + 1),
    localparam int unsigned StageAddrW = 1 + ThreadW,
    localparam int unsigned OutPageW = $clog2(OutPages),
    localparam int unsigned OutAddrW = $clog2(OutPages * OutWords)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic         [   NumRows-1:0]              push_i,
    input  logic         [   NumRows-1:0][RegionW-1:0] push_lane_i,
    input  logic         [   NumRows-1:0][ThreadW-1:0] push_slot_i,
    input  logic         [   NumRows-1:0][  RankW-1:0] push_pos_i,
    input  logic                                       push_stage_i,
    input  logic         [  OutPageW-1:0]              push_page_i,
    input  logic                                       hdr_valid_i,
    input  logic         [  OutPageW-1:0]              hdr_page_i,
    input  header_word_t                               hdr_word_i,
    output logic                                       st_re_o,
    output logic         [   RegionW-1:0]              st_lane_o,
    output logic         [StageAddrW-1:0]              st_addr_o,
    input  track_word_t                                st_rdata_i,
    output logic                                       ob_we_o,
    output logic         [  OutAddrW-1:0]              ob_waddr_o,
    output logic         [    TrackW-1:0]              ob_wdata_o,
    output logic         [  OutPageW-1:0]              ob_wpage_o
);

  localparam int unsigned FifoDepth = MaxTracks;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned OutWordW = $clog2(OutWords);
  localparam int unsigned SlotPosW = $clog2(MaxTracks);

  typedef struct packed {
    logic                stage;
    logic [OutPageW-1:0] page;
    logic [RegionW-1:0]  lane;
    logic [ThreadW-1:0]  slot;
    logic [SlotPosW-1:0] pos;
  } entry_t;

  // track queue, two pushes and one pop per cycle
  entry_t                fifo_q   [FifoDepth];
  logic   [FifoPtrW-1:0] wr_ptr_q;
  logic   [FifoPtrW-1:0] rd_ptr_q;
  logic   [  FifoPtrW:0] count_q;
  entry_t                entry    [  NumRows];
  logic   [         1:0] num_push;
  logic                  pop;
  entry_t                head;

  always_comb begin
    for (int i = 0; i < NumRows; i++) begin
      entry[i] = '{
          stage: push_stage_i,
          page: push_page_i,
          lane: push_lane_i[i],
          slot: push_slot_i[i],
          pos: SlotPosW'(push_pos_i[i])
      };
    end
    num_push = 2'(push_i[0]) + 2'(push_i[1]);
    head     = fifo_q[rd_ptr_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + FifoPtrW'(num_push);
      rd_ptr_q <= rd_ptr_q + FifoPtrW'(pop);
      count_q  <= count_q + (FifoPtrW + 1)'(num_push) - (FifoPtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      fifo_q[wr_ptr_q] <= entry[0];
    end
    if (push_i[1]) begin
      fifo_q[wr_ptr_q+FifoPtrW'(push_i[0])] <= entry[1];
    end
  end

  // header request
  logic                        hdr_pending_q;
  logic         [OutPageW-1:0] hdr_page_q;
  header_word_t                hdr_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_pending_q <= 1'b0;
      hdr_page_q    <= '0;
    end else if (hdr_valid_i) begin
      hdr_pending_q <= 1'b1;
      hdr_page_q    <= hdr_page_i;
    end else begin
      hdr_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hdr_valid_i) begin
      hdr_word_q <= hdr_word_i;
    end
  end

  // issue, the header ahead of any track word
  logic                issue_hdr;
  logic                p1_valid_q;
  logic                p1_hdr_q;
  logic [OutPageW-1:0] p1_page_q;
  logic [OutWordW-1:0] p1_word_q;

  always_comb begin
    issue_hdr = hdr_pending_q;
    pop       = !hdr_pending_q && count_q != '0;
    st_re_o   = pop;
    st_lane_o = head.lane;
    st_addr_o = {head.stage, head.slot};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue_hdr || pop;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_hdr_q  <= issue_hdr;
    p1_page_q <= issue_hdr ? hdr_page_q : head.page;
    p1_word_q <= issue_hdr ? '0 : OutWordW'(head.pos) + 1'b1;
  end

  // output buffer write
  logic                we_q;
  logic [OutAddrW-1:0] waddr_q;
  logic [  TrackW-1:0] wdata_q;
  logic [OutPageW-1:0] wpage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    waddr_q <= OutAddrW'(p1_page_q * OutWords) + OutAddrW'(p1_word_q);
    wdata_q <= p1_hdr_q ? TrackW'(hdr_word_q) : TrackW'(st_rdata_i);
    wpage_q <= p1_page_q;
  end

  assign ob_we_o    = we_q;
  assign ob_waddr_o = waddr_q;
  assign ob_wdata_o = wdata_q;
  assign ob_wpage_o = wpage_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(two_rows, NumRows == 2)
  `GCT_ASSERT(fifo_no_overflow, 32'(count_q) + 32'(num_push) <= FifoDepth)
  `GCT_ASSERT(header_not_pending, hdr_valid_i |-> !hdr_pending_q)
  `GCT_ASSERT(pos0_in_range, push_i[0] |-> 32'(push_pos_i[0]) < MaxTracks)
  `GCT_ASSERT(pos1_in_range, push_i[1] |-> 32'(push_pos_i[1]) < MaxTracks)
  // verilator lint_on SYNCASYNCNET

endmodule
