module tb_format_n1;

  tb_format_pulse #(.Lanes(1)) u_tb ();

endmodule
