module tb_dup5;

  // the displaced build, eleven seed types and tracks with d0
  tb_dup #(
      .Types(11),
      .FitD0(1'b1)
  ) u_tb ();

endmodule
