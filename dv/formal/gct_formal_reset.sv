module gct_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  // the proof starts in reset, the only state with known values
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  reset_released :
  cover property (@(posedge clk_i) !init_q && rst_ni);

`ifdef FORMAL
  always_comb begin
    if (init_q) begin
      reset_first : assume (!rst_ni);
    end
  end
`else
  reset_first :
  assume property (@(posedge clk_i) init_q |-> !rst_ni);
`endif

endmodule
