module tb_seed;

  seed_bench #(
    .NumRegions(8),
    .NumTypes  (8),
    .NumEvents (192),
    .Seed      (1)
  ) u_bench ();

endmodule
