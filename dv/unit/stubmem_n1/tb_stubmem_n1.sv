module tb_stubmem_n1;

  tb_stubmem #(.NumMems(1)) u_bench ();

endmodule
