module tb_unpack_pulse_n2;

  tb_unpack_pulse #(.NumLinks(2)) u_bench ();

endmodule
