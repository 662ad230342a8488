// the banks on the register file models of the ASAP7 build
module tb_stubmem_macro;

  localparam int NumMems = 2;

  tb_stubmem #(.NumMems(NumMems)) u_bench ();

  // a bank built from flops would pass the stream checks as well, so the mapping is checked
  for (genvar m = 0; m < NumMems; m++) begin : gen_mem
    for (genvar b = 0; b < gct_pkg::MemBanks; b++) begin : gen_bank
      initial begin
        if (!u_bench.u_dut.gen_mem[m].u_cell.gen_bank[b].u_seed_copy.UseMacro
            || !u_bench.u_dut.gen_mem[m].u_cell.gen_bank[b].u_match_copy.UseMacro) begin
          $fatal(1, "FAIL bank %0d of memory %0d is not on register files", b, m);
        end
      end
    end
  end

endmodule
