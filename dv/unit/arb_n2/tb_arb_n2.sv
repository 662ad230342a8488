module tb_arb_n2;

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (8),
      .NumMatchEngines(2),
      .NumEvents      (1000),
      .Seed           (5),
      .Saturate       (1'b1),
      .SatWeight      ('{0: '{0: 4'd3, default: 4'd1}, default: '0})
  ) u_bench ();

endmodule
