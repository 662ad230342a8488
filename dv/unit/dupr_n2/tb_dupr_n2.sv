module tb_dupr_n2;

  tb_dupr_pulse #(.Regions(2)) u_tb ();

endmodule
