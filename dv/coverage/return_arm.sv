module return_arm;

  logic clk = 1'b0;
  int cycle = 0;
  int in_range = 0;
  logic signed [7:0] block_q;
  logic signed [7:0] single_q;

  function automatic logic signed [7:0] sat_block(input logic signed [15:0] value);
    logic signed [15:0] upper;
    upper = value >>> 7;
    if (upper == '0 || upper == '1) begin
      return value[7:0];
    end
    return value[15] ? 8'sh80 : 8'sh7f;
  endfunction

  function automatic logic signed [7:0] sat_single(input logic signed [15:0] value);
    logic signed [15:0] upper;
    logic signed [ 7:0] result;
    upper = value >>> 7;
    if (upper == '0 || upper == '1) begin
      result = value[7:0];
    end else begin
      result = value[15] ? 8'sh80 : 8'sh7f;
    end
    return result;
  endfunction

  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    block_q  <= sat_block(16'(cycle * 37));
    single_q <= sat_single(16'(cycle * 37));
    in_range <= in_range + int'(cycle * 37 < 128);
    cycle    <= cycle + 1;
    if (cycle == 20) begin
      $display("in-range calls %0d", in_range);
      $finish;
    end
  end

endmodule
