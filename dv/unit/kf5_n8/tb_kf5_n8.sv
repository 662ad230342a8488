module tb_kf5_n8;

  tb_kf5_pulse #(.Lanes(8)) u_tb ();

endmodule
