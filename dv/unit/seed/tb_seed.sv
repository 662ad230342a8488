module tb_seed;

  seed_bench #(
    .NumRegions(8),
    .NumTypes  (2),
    .NumEvents (64),
    .Seed      (1)
  ) u_bench ();

endmodule
