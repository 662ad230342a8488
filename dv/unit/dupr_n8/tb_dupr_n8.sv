module tb_dupr_n8;

  tb_dupr_pulse #(.Regions(8)) u_tb ();

endmodule
