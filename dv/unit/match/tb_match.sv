module tb_match;

  match_bench #(
      .NumRegions     (8),
      .NumTypes       (8),
      .NumMatchEngines(16),
      .NumEvents      (200),
      .Seed           (1)
  ) u_bench ();

endmodule
