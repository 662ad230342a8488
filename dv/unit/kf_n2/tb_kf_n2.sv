module tb_kf_n2;

  tb_kf_pulse #(.Lanes(2)) u_tb ();

endmodule
