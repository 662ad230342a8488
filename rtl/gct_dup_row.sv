`include "gct_assert.svh"

module gct_dup_row
  import gct_pkg::*;
#(
    parameter int unsigned NumTracks = NumLanes * ThreadsPerLane,
    localparam int unsigned IdxW = $clog2(NumTracks),
    localparam int unsigned OrderW = Chi2W + CidW
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   issue_i,
    input  logic    [     IdxW-1:0]                index_i,
    input  logic    [NumTracks-1:0]                valid_i,
    input  logic    [NumTracks-1:0][   OrderW-1:0] order_i,
    input  logic    [NumTracks-1:0][NumLayers-1:0] hit_i,
    input  origin_t [NumTracks-1:0][NumLayers-1:0] origin_i,
    output logic                                   done_o,
    output logic    [     IdxW-1:0]                done_index_o,
    output logic                                   removed_o
);

  localparam int unsigned MinShared = 2;

  // track under test
  logic                    a_issue_q;
  logic    [     IdxW-1:0] a_index_q;
  logic                    a_valid_q;
  logic    [   OrderW-1:0] a_order_q;
  logic    [NumLayers-1:0] a_hit_q;
  origin_t [NumLayers-1:0] a_origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_issue_q <= 1'b0;
    end else begin
      a_issue_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_index_q  <= index_i;
    a_valid_q  <= valid_i[index_i];
    a_order_q  <= order_i[index_i];
    a_hit_q    <= hit_i[index_i];
    a_origin_q <= origin_i[index_i];
  end

  // every other track against it
  logic [NumTracks-1:0] beat;
  logic                 b_issue_q;
  logic [     IdxW-1:0] b_index_q;
  logic                 b_valid_q;
  logic [NumTracks-1:0] beat_q;

  always_comb begin
    for (int j = 0; j < NumTracks; j++) begin
      logic [NumLayers-1:0] shared;
      logic [$clog2(NumLayers+1)-1:0] shared_count;
      shared_count = '0;
      for (int l = 0; l < NumLayers; l++) begin
        shared[l] = a_hit_q[l] && hit_i[j][l] && (a_origin_q[l] == origin_i[j][l]);
        shared_count += shared[l];
      end
      beat[j] = valid_i[j] && (32'(shared_count) >= MinShared) && (order_i[j] < a_order_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_issue_q <= 1'b0;
    end else begin
      b_issue_q <= a_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_index_q <= a_index_q;
    b_valid_q <= a_valid_q;
    beat_q    <= beat;
  end

  // result
  logic            done_q;
  logic [IdxW-1:0] done_index_q;
  logic            removed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= b_issue_q;
    end
  end

  always_ff @(posedge clk_i) begin
    done_index_q <= b_index_q;
    removed_q    <= b_valid_q && |beat_q;
  end

  assign done_o       = done_q;
  assign done_index_o = done_index_q;
  assign removed_o    = removed_q;

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset through disable iff
  `GCT_ASSERT(issue_in_range, issue_i |-> 32'(index_i) < NumTracks)
  // verilator lint_on SYNCASYNCNET

endmodule
