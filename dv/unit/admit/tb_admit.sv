module tb_admit;

  admit_bench #(
      .NumRandom(100),
      .Wide     (1'b0)
  ) u_bench ();

endmodule
