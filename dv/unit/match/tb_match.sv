module tb_match;

  match_bench #(
      .NumRegions     (8),
      .NumTypes       (2),
      .NumMatchEngines(16),
      .NumEvents      (400),
      .Seed           (1)
  ) u_bench ();

endmodule
