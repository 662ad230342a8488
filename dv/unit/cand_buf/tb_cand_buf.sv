module tb_cand_buf;

  cand_buf_bench #(
      .Types    (8),
      .NumEvents(200)
  ) u_bench ();

endmodule
