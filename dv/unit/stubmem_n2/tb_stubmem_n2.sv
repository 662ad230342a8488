module tb_stubmem_n2;

  tb_stubmem #(.NumMems(2)) u_bench ();

endmodule
