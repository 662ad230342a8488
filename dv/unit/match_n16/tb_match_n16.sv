module tb_match_n16;

  match_pulse_bench #(
      .NumMatchEngines(16),
      .NumTypes       (8),
      .TrialsPerEngine(8),
      .Seed           (16)
  ) u_bench ();

endmodule
