module tb_kf5_n1;

  tb_kf5_pulse #(.Lanes(1)) u_tb ();

endmodule
