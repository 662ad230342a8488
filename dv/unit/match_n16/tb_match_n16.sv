module tb_match_n16;

  match_pulse_bench #(
      .NumMatchEngines(16),
      .TrialsPerEngine(6),
      .Seed           (16)
  ) u_bench ();

endmodule
