module tb_kf_n1;

  tb_kf_pulse #(.Lanes(1)) u_tb ();

endmodule
