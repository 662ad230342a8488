module tb_kf5_n2;

  tb_kf5_pulse #(.Lanes(2)) u_tb ();

endmodule
