`include "gct_assert.svh"

module gct_monitor_sum #(
    parameter int unsigned NumInputs = 4,
    parameter int unsigned InW       = 8,
    parameter int unsigned OutW      = 16
) (
    input  logic            clk_i,
    input  logic [ InW-1:0] value_i[NumInputs],
    output logic [OutW-1:0] sum_o
);

  // three stages, four-input adds after the first, so every instance has the same latency.
  // More than 64 inputs widen the adds of the first stage.
  localparam int unsigned Fanin = 4;
  localparam int unsigned Mid = Fanin * Fanin;
  localparam int unsigned Top = Fanin;
  localparam int unsigned LeafFanin = NumInputs > Fanin * Mid ? (NumInputs + Mid - 1) / Mid : Fanin;
  localparam int unsigned Leaves = LeafFanin * Mid;
  localparam int unsigned SumW = InW + $clog2(Leaves);

  logic [SumW-1:0] leaf[Leaves];
  logic [SumW-1:0] mid_q[Mid];
  logic [SumW-1:0] top_q[Top];
  logic [SumW-1:0] total_q;

  always_comb begin
    for (int i = 0; i < Leaves; i++) begin
      leaf[i] = (i < NumInputs) ? SumW'(value_i[i]) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Mid; i++) begin
      logic [SumW-1:0] group;
      group = '0;
      for (int j = 0; j < LeafFanin; j++) begin
        group = group + leaf[LeafFanin*i+j];
      end
      mid_q[i] <= group;
    end
    for (int i = 0; i < Top; i++) begin
      top_q[i] <= (mid_q[Fanin*i] + mid_q[Fanin*i+1]) + (mid_q[Fanin*i+2] + mid_q[Fanin*i+3]);
    end
    total_q <= (top_q[0] + top_q[1]) + (top_q[2] + top_q[3]);
  end

  if (SumW > OutW) begin : g_sat
    assign sum_o = (total_q > SumW'({OutW{1'b1}})) ? '1 : total_q[OutW-1:0];
  end else begin : g_wide
    assign sum_o = OutW'(total_q);
  end

  `GCT_ASSERT_INIT(inputs_fit_tree, NumInputs <= Leaves)

endmodule
