module tb_unpack_pulse_n1;

  tb_unpack_pulse #(.NumLinks(1)) u_bench ();

endmodule
