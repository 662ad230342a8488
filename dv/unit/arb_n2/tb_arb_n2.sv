module tb_arb_n2;

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (2),
      .NumMatchEngines(2),
      .NumEvents      (1000),
      .Seed           (5),
      .Saturate       (1'b1),
      .SatWeight      ({4'd1, 4'd3})
  ) u_bench ();

endmodule
