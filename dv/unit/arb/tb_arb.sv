module tb_arb;

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (8),
      .NumMatchEngines(16),
      .NumEvents      (400),
      .Seed           (1)
  ) u_bench ();

endmodule
