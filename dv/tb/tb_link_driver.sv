`include "gct_assert.svh"

module tb_link_driver
  import gct_pkg::*;
  import tb_pkg::*;
#(
    parameter int unsigned Link = 0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output stub_word_t        stub_o,
    output logic              stub_valid_o,
    output logic       [31:0] frame_o,
    output logic              frame_valid_o,
    output logic              frame_kind_o
);

  link_cycle_t pending[$];
  int unsigned epoch;
  bit busy;

  initial begin
    stub_o = '0;
    stub_valid_o = 1'b0;
    frame_o = '0;
    frame_valid_o = 1'b0;
    frame_kind_o = 1'b0;
  end

  always @(posedge clk_i) begin
    link_cycle_t value;
    if (epoch != link_epoch) begin
      pending.delete();
      epoch = link_epoch;
    end
    if (pending.size() == 0 && link_queue[Link].size() > 0)
      link_queue[Link].pop_front().expand(pending);
    value = pending.size() > 0 ? pending.pop_front() : idle_cycle();
    busy  = pending.size() > 0;
    stub_o <= value.stub;
    stub_valid_o <= value.stub_valid;
    frame_o <= value.frame;
    frame_valid_o <= value.frame_valid;
    frame_kind_o <= value.frame_kind;
  end

  `GCT_ASSERT(FrameKindKnown, frame_valid_o |-> !$isunknown(frame_kind_o))

endmodule
