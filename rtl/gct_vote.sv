`include "gct_assert.svh"

module gct_vote
  import gct_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    // reduced sizes for unit tests override the package value
    parameter int unsigned NumLinks = gct_pkg::NumLinks
    // verilator lint_on VARHIDDEN
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET
    // the reset also disables the assertions
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic  [NumLinks-1:0]           header_i,
    input  logic  [NumLinks-1:0][TagW-1:0] tag_i,
    input  logic  [   LinkW-1:0]           threshold_i,
    output vote_t                          vote_o
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = (NumLinks + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupCountW = $clog2(GroupSize + 1);
  localparam int unsigned TotalW = $clog2(NumLinks + 1);

  // stage 1: pairwise tag compare and partial counts per group of links
  logic [NumLinks-1:0][NumGroups-1:0][GroupCountW-1:0] partial_d, partial_q;
  logic [NumLinks-1:0][TagW-1:0] tag_q;
  logic [LinkW-1:0] threshold_q;

  always_comb begin
    for (int i = 0; i < NumLinks; i++) begin
      for (int g = 0; g < NumGroups; g++) begin
        partial_d[i][g] = '0;
        for (int j = g * GroupSize; j < (g + 1) * GroupSize && j < NumLinks; j++) begin
          if (header_i[i] && header_i[j] && tag_i[i] == tag_i[j]) begin
            partial_d[i][g] = partial_d[i][g] + GroupCountW'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q   <= '0;
      tag_q       <= '0;
      threshold_q <= LinkW'(1);
    end else begin
      partial_q   <= partial_d;
      tag_q       <= tag_i;
      threshold_q <= (threshold_i == '0) ? LinkW'(1) : threshold_i;
    end
  end

  // stage 2: totals against the threshold, lowest agreeing link wins
  logic [NumLinks-1:0] agree;
  vote_t vote_d, vote_q;

  always_comb begin
    for (int i = 0; i < NumLinks; i++) begin
      logic [TotalW-1:0] total;
      total = '0;
      for (int g = 0; g < NumGroups; g++) begin
        total = total + TotalW'(partial_q[i][g]);
      end
      agree[i] = 32'(total) >= 32'(threshold_q);
    end
  end

  always_comb begin
    vote_d = '0;
    for (int i = NumLinks - 1; i >= 0; i--) begin
      if (agree[i]) begin
        vote_d.found = 1'b1;
        vote_d.tag   = tag_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_q <= '0;
    end else begin
      vote_q <= vote_d;
    end
  end

  assign vote_o = vote_q;

  `GCT_ASSERT(threshold_never_zero, threshold_q != '0)
  `GCT_ASSERT(found_needs_header, vote_q.found |-> $past(|partial_q))

endmodule
