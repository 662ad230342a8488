module tb_arb_sat;

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (11),
      .NumMatchEngines(16),
      .NumEvents      (1000),
      .Seed           (3),
      .Saturate       (1'b1),
      .SatWeight      ({4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd1, 4'd2, 4'd1, 4'd1, 4'd1, 4'd2})
  ) u_bench ();

endmodule
