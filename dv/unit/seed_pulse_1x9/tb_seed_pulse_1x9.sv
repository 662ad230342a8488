module tb_seed_pulse_1x9;

  seed_pulse_trip_bench #(
    .NumRegions(1),
    .NumTypes  (9),
    .Seed      (109)
  ) u_bench ();

endmodule
