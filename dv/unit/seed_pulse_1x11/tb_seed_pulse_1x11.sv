module tb_seed_pulse_1x11;

  seed_pulse_trip_bench #(
    .NumRegions(1),
    .NumTypes  (11),
    .Seed      (111)
  ) u_bench ();

endmodule
