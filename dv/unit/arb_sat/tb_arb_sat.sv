module tb_arb_sat;

  import gct_pkg::*;

  // weights of types 0 to 7: all 1, then 2 on types 0 to 3, 4 on types 0 and 1, and 4, 3, 2 on
  // types 0 to 2, the others 1
  localparam logic [3:0][NumSeedTypesMax-1:0][WeightW-1:0] Weights = '{
      0: '{default: 4'd1},
      1: '{0: 4'd2, 1: 4'd2, 2: 4'd2, 3: 4'd2, default: 4'd1},
      2: '{0: 4'd4, 1: 4'd4, default: 4'd1},
      3: '{0: 4'd4, 1: 4'd3, 2: 4'd2, default: 4'd1}
  };

  arb_bench #(
      .NumRegions     (8),
      .NumTypes       (8),
      .NumMatchEngines(16),
      .NumEvents      (1000),
      .Seed           (3),
      .Saturate       (1'b1),
      .SatSets        (4),
      .SatWeight      (Weights)
  ) u_bench ();

endmodule
