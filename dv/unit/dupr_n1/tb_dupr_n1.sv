module tb_dupr_n1;

  tb_dupr_pulse #(.Regions(1)) u_tb ();

endmodule
