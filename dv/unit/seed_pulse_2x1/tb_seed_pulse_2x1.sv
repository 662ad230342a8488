module tb_seed_pulse_2x1;

  seed_pulse_bench #(
    .NumRegions(2),
    .NumTypes  (1),
    .Seed      (21)
  ) u_bench ();

endmodule
