module tb_format_n2;

  tb_format_pulse #(.Lanes(2)) u_tb ();

endmodule
