`include "gct_assert.svh"

module gct_kf_delay #(
    parameter int unsigned Width = 1,
    parameter int unsigned Depth = 1
) (
    input  logic             clk_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] pipe_q[Depth];

  always_ff @(posedge clk_i) begin
    pipe_q[0] <= data_i;
    for (int unsigned k = 1; k < Depth; k++) begin
      pipe_q[k] <= pipe_q[k-1];
    end
  end

  assign data_o = pipe_q[Depth-1];

  `GCT_ASSERT_INIT(depth_positive, Depth > 0)

endmodule
