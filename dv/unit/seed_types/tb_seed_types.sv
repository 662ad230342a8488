module tb_seed_types;

  seed_bench #(
    .NumRegions(1),
    .NumTypes  (8),
    .NumEvents (144),
    .Seed      (7)
  ) u_bench ();

endmodule
