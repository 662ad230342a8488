`timescale 1ps / 1ps

module reset_x_tb;
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  wire valid;
  integer cycle;

  always #1111 clk = ~clk;

  // every data input is left open, so it reads as X
  gct_seed_calc dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(1'b0),
      .valid_o(valid)
  );

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < 16; cycle = cycle + 1) begin
      @(negedge clk);
      if (valid !== 1'b0) begin
        $display("FAIL valid_o is %b in cycle %0d after reset", valid, cycle);
        $finish;
      end
    end
    $display("PASS valid_o known and low for 16 cycles after reset");
    $finish;
  end
endmodule
