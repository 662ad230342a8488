module tb_match_t11;

  match_bench #(
      .NumRegions     (8),
      .NumTypes       (gct_pkg::NumSeedTypesDisplaced),
      .NumMatchEngines(16),
      .NumEvents      (120),
      .Seed           (11),
      .Displaced      (1'b1)
  ) u_bench ();

endmodule
