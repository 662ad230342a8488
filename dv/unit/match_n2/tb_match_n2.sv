module tb_match_n2;

  match_pulse_bench #(
      .NumMatchEngines(2),
      .NumTypes       (8),
      .TrialsPerEngine(24),
      .Seed           (2)
  ) u_bench ();

endmodule
