module tb_arb_t11;

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (11),
      .NumMatchEngines(16),
      .NumEvents      (400),
      .Seed           (7)
  ) u_bench ();

endmodule
