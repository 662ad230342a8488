module tb_kf_n8;

  tb_kf_pulse #(.Lanes(8)) u_tb ();

endmodule
