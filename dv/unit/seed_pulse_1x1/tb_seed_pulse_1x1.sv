module tb_seed_pulse_1x1;

  seed_pulse_bench #(
    .NumRegions(1),
    .NumTypes  (1),
    .Seed      (11)
  ) u_bench ();

endmodule
