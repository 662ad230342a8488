module tb_seed_pulse_8x2;

  seed_pulse_bench #(
    .NumRegions(8),
    .NumTypes  (2),
    .Seed      (82)
  ) u_bench ();

endmodule
