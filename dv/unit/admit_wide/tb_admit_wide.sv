module tb_admit_wide;

  admit_bench #(
      .NumRandom(20),
      .Wide     (1'b1)
  ) u_bench ();

endmodule
