module tb_seed_pulse_8x8;

  seed_pulse_bench #(
    .NumRegions(8),
    .NumTypes  (8),
    .Seed      (88)
  ) u_bench ();

endmodule
