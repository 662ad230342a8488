module tb_seed_pulse_1x2;

  seed_pulse_bench #(
    .NumRegions(1),
    .NumTypes  (2),
    .Seed      (12)
  ) u_bench ();

endmodule
