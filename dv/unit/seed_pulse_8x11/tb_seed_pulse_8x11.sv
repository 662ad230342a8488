module tb_seed_pulse_8x11;

  seed_pulse_trip_bench #(
    .NumRegions(8),
    .NumTypes  (11),
    .Seed      (188)
  ) u_bench ();

endmodule
