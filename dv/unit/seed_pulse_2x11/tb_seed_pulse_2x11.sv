module tb_seed_pulse_2x11;

  seed_pulse_trip_bench #(
    .NumRegions(2),
    .NumTypes  (11),
    .Seed      (122)
  ) u_bench ();

endmodule
