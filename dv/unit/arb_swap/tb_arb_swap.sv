module tb_arb_swap;

  arb_bench #(
      .NumRegions     (4),
      .NumTypes       (8),
      .NumMatchEngines(2),
      .NumEvents      (600),
      .Seed           (11),
      .Swap           (1'b1)
  ) u_bench ();

endmodule
