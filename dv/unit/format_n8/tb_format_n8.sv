module tb_format_n8;

  tb_format_pulse #(.Lanes(8)) u_tb ();

endmodule
