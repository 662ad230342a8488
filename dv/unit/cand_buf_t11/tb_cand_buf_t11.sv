module tb_cand_buf_t11;

  cand_buf_bench #(
      .Types    (11),
      .NumEvents(200)
  ) u_bench ();

endmodule
