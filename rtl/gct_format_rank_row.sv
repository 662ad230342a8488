`include "gct_assert.svh"

module gct_format_rank_row
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // the unit size is a parameter named like the package constant it defaults to
    parameter int unsigned NumLanes = gct_pkg::NumLanes,
    // verilator lint_on VARHIDDEN
    localparam int unsigned NumTracks = NumLanes * ThreadsPerLane,
    localparam int unsigned KeyW = ParW + CidW,
    localparam int unsigned RankW = $clog2(NumTracks + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 issue_i,
    input  logic [  RegionW-1:0]                 lane_i,
    input  logic [  ThreadW-1:0]                 slot_i,
    input  logic [NumTracks-1:0]                 kept_i,
    input  logic [NumTracks-1:0][      KeyW-1:0] key_i,
    input  logic [ NumLanes-1:0][RegionCapW-1:0] cap_i,
    output logic                                 push_o,
    output logic [  RegionW-1:0]                 push_lane_o,
    output logic [  ThreadW-1:0]                 push_slot_o,
    output logic [    RankW-1:0]                 push_pos_o
);

  localparam int unsigned NumSlots = ThreadsPerLane;
  localparam int unsigned IdxW = $clog2(NumTracks);
  localparam int unsigned LaneCountW = $clog2(NumSlots + 1);

  // track under test
  logic               a_issue_q;
  logic [RegionW-1:0] a_lane_q;
  logic [ThreadW-1:0] a_slot_q;
  logic               a_kept_q;
  logic [   KeyW-1:0] a_key_q;
  logic [   IdxW-1:0] index;

  assign index = IdxW'(lane_i * NumSlots + slot_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_issue_q <= 1'b0;
    end else begin
      a_issue_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_lane_q <= lane_i;
    a_slot_q <= slot_i;
    a_kept_q <= kept_i[index];
    a_key_q  <= key_i[index];
  end

  // tracks ranked before it
  logic                 b_issue_q;
  logic [  RegionW-1:0] b_lane_q;
  logic [  ThreadW-1:0] b_slot_q;
  logic                 b_kept_q;
  logic [NumTracks-1:0] before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_issue_q <= 1'b0;
    end else begin
      b_issue_q <= a_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_lane_q <= a_lane_q;
    b_slot_q <= a_slot_q;
    b_kept_q <= a_kept_q;
    for (int j = 0; j < NumTracks; j++) begin
      before_q[j] <= kept_i[j] && (key_i[j] < a_key_q);
    end
  end

  // per-lane counts
  logic                                c_issue_q;
  logic [ RegionW-1:0]                 c_lane_q;
  logic [ ThreadW-1:0]                 c_slot_q;
  logic                                c_kept_q;
  logic [NumLanes-1:0][LaneCountW-1:0] c_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_issue_q <= 1'b0;
    end else begin
      c_issue_q <= b_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_lane_q <= b_lane_q;
    c_slot_q <= b_slot_q;
    c_kept_q <= b_kept_q;
    for (int r = 0; r < NumLanes; r++) begin
      c_count_q[r] <= LaneCountW'($countones(before_q[r*NumSlots+:NumSlots]));
    end
  end

  // a region keeps its first region_cap tracks, so the survivors of a region ranked ahead are
  // the smaller of its count and its cap
  logic                                d_issue_q;
  logic [ RegionW-1:0]                 d_lane_q;
  logic [ ThreadW-1:0]                 d_slot_q;
  logic                                d_keep_q;
  logic [NumLanes-1:0][LaneCountW-1:0] d_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_issue_q <= 1'b0;
    end else begin
      d_issue_q <= c_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    logic own_open;
    own_open = 1'b0;
    for (int r = 0; r < NumLanes; r++) begin
      if (c_lane_q == RegionW'(r)) begin
        own_open = RegionCapW'(c_count_q[r]) < cap_i[r];
      end
      d_ahead_q[r] <= (RegionCapW'(c_count_q[r]) < cap_i[r]) ? c_count_q[r] : LaneCountW'(cap_i[r]);
    end
    d_lane_q <= c_lane_q;
    d_slot_q <= c_slot_q;
    d_keep_q <= c_kept_q && own_open;
  end

  // position among the survivors
  logic               push_q;
  logic [RegionW-1:0] push_lane_q;
  logic [ThreadW-1:0] push_slot_q;
  logic [  RankW-1:0] push_pos_q;
  logic [  RankW-1:0] position;

  always_comb begin
    position = '0;
    for (int r = 0; r < NumLanes; r++) begin
      position += RankW'(d_ahead_q[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
    end else begin
      push_q <= d_issue_q && d_keep_q && 32'(position) < MaxTracks;
    end
  end

  always_ff @(posedge clk_i) begin
    push_lane_q <= d_lane_q;
    push_slot_q <= d_slot_q;
    push_pos_q  <= position;
  end

  assign push_o      = push_q;
  assign push_lane_o = push_lane_q;
  assign push_slot_o = push_slot_q;
  assign push_pos_o  = push_pos_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT(issue_in_range, issue_i |-> 32'(lane_i) < NumLanes && 32'(slot_i) < NumSlots)
  // verilator lint_on SYNCASYNCNET

endmodule
