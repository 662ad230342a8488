module tb_format5;

  // the displaced build, whose track words carry d0
  tb_format #(.FitD0(1'b1)) u_tb ();

endmodule
