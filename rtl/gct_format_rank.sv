`include "gct_assert.svh"

module gct_format_rank
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumLanes = gct_pkg::NumLanes,
    // verilator lint_on VARHIDDEN
    localparam int unsigned NumRows = 2,
    localparam int unsigned NumTracks = NumLanes * ThreadsPerLane,
    localparam int unsigned KeyW = ParW + CidW,
    localparam int unsigned RankW = $clog2(NumTracks + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic [NumTracks-1:0]                 kept_i,
    input  logic [NumTracks-1:0][      KeyW-1:0] key_i,
    input  logic [ NumLanes-1:0][RegionCapW-1:0] cap_i,
    output logic [  NumRows-1:0]                 push_o,
    output logic [  NumRows-1:0][   RegionW-1:0] push_lane_o,
    output logic [  NumRows-1:0][   ThreadW-1:0] push_slot_o,
    output logic [  NumRows-1:0][     RankW-1:0] push_pos_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned PairsPerLane = NumSlots / NumRows;

  // pass sequence, one slot pair of one lane per cycle
  logic               active_q;
  logic [RegionW-1:0] lane_q;
  logic [ThreadW-1:0] pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      lane_q   <= '0;
      pair_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      lane_q   <= '0;
      pair_q   <= '0;
    end else if (active_q) begin
      if (32'(pair_q) == PairsPerLane - 1) begin
        pair_q   <= '0;
        lane_q   <= lane_q + 1'b1;
        active_q <= 32'(lane_q) != NumLanes - 1;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NumRows; i++) begin : g_row
    gct_format_rank_row #(
        .NumLanes(NumLanes)
    ) u_row (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .issue_i    (active_q),
        .lane_i     (lane_q),
        .slot_i     (ThreadW'(NumRows * pair_q + i)),
        .kept_i     (kept_i),
        .key_i      (key_i),
        .cap_i      (cap_i),
        .push_o     (push_o[i]),
        .push_lane_o(push_lane_o[i]),
        .push_slot_o(push_slot_o[i]),
        .push_pos_o (push_pos_o[i])
    );
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT_INIT(rows_divide_slots, NumSlots % NumRows == 0)
  `GCT_ASSERT(start_while_idle, start_i |-> !active_q)
  // verilator lint_on SYNCASYNCNET

endmodule
