module tb_match_n1;

  match_pulse_bench #(
      .NumMatchEngines(1),
      .NumTypes       (8),
      .TrialsPerEngine(24),
      .Seed           (1)
  ) u_bench ();

endmodule
