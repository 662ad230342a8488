module tb_admit_t11;

  // the displaced build, where 88 quota entries can change from one event to the next, one table
  // write a cycle
  admit_bench #(
      .NumRandom(40),
      .Types    (11),
      .EventGap (96),
      .NumPar   (5)
  ) u_bench ();

endmodule
